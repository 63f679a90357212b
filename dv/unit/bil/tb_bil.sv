`timescale 1ns / 1ps

module tb_bil;
  import wci_cfg_pkg::*;
  import wci_pkg::*;

  localparam int unsigned FirstBoundaryPeriod = 7;
  localparam longint unsigned WatchdogCycles = 64'd40_000_000;

  logic clk = 1'b0;
  logic rst_n = 1'b1;
  always #7.8125 clk = ~clk;

  wci_tick_t tick;
  wci_timebase_t timebase;
  wci_bil_cfg_t cfg;
  wci_stim_status_t stim_status;
  wci_bt_bit_t bin_bit;
  logic bin_tx;
  logic bin_active;
  wci_steer_t steer;
  wci_bil_status_t status;
  logic busy;
  logic unit_clk;

  wci_clock_gate u_gate (
      .clk_i        (clk),
      .enable_i     (busy || !rst_n),
      .test_enable_i(1'b0),
      .gated_clk_o  (unit_clk)
  );

  wci_bil dut (
      .clk_i        (unit_clk),
      .rst_ni       (rst_n),
      .tick_i       (tick),
      .timebase_i   (timebase),
      .cfg_i        (cfg),
      .stim_status_i(stim_status),
      .bin_bit_i    (bin_bit),
      .bin_tx_o     (bin_tx),
      .bin_active_o (bin_active),
      .steer_o      (steer),
      .status_o     (status),
      .busy_o       (busy)
  );

  wci_bil_logger #(
      .LogArg("out")
  ) u_log (
      .clk_i        (clk),
      .rst_ni       (rst_n),
      .tick_i       (tick),
      .timebase_i   (timebase),
      .cfg_i        (cfg),
      .stim_status_i(stim_status),
      .bin_bit_i    (bin_bit),
      .bin_tx_i     (bin_tx),
      .bin_active_i (bin_active),
      .steer_i      (steer),
      .status_i     (status)
  );

  // scenario items: commits, stim status, received bits and resets
  typedef enum int {
    ITEM_CFG,
    ITEM_STIM,
    ITEM_BIT,
    ITEM_RESET
  } item_kind_e;

  typedef struct {
    longint t;
    item_kind_e kind;
    int unsigned a[BIL_CFG_WORDS+1];
  } item_t;

  item_t timeline[$];
  item_t by_slot[int][$];
  item_t by_boundary[int][$];
  int end_slot = -2;
  longint end_delta = 0;
  longint end_cycle = -1;

  task automatic schedule(item_t item);
    int k;
    k = timeline.size();
    while (k > 0 && timeline[k-1].t > item.t) k--;
    timeline.insert(k, item);
  endtask

  task automatic read_scenario(string path);
    int fd, code, slot_ref, delta, count, offset, data;
    int unsigned word;
    string token, kind;
    fd = $fopen(path, "r");
    if (fd == 0) $fatal(1, "cannot open %s", path);
    forever begin
      code = $fscanf(fd, "%s", token);
      if (code != 1) break;
      if (token == "end") begin
        code = $fscanf(fd, "%d %d", end_slot, end_delta);
        if (code != 2) $fatal(1, "bad end line");
        if (end_slot < 0) end_cycle = end_delta;
        continue;
      end
      if (token != "at" && token != "atb") $fatal(1, "unknown scenario item %s", token);
      code = $fscanf(fd, "%d %d %s", slot_ref, delta, kind);
      if (code != 3) $fatal(1, "bad item");
      if (kind == "burst") begin
        code = $fscanf(fd, "%d", count);
        for (int j = 0; j < count; j++) begin
          item_t item;
          code = $fscanf(fd, "%d %d", offset, data);
          if (code != 2) $fatal(1, "bad burst");
          item.t = delta + offset;
          item.kind = ITEM_BIT;
          item.a[0] = data;
          if (slot_ref < 0) schedule(item);
          else if (token == "atb") by_boundary[slot_ref].push_back(item);
          else by_slot[slot_ref].push_back(item);
        end
      end else begin
        item_t item;
        int words;
        item.t = delta;
        case (kind)
          "cfg": begin
            item.kind = ITEM_CFG;
            words = BIL_CFG_WORDS + 1;
          end
          "stim": begin
            item.kind = ITEM_STIM;
            words = 3;
          end
          "reset": begin
            item.kind = ITEM_RESET;
            words = 1;
          end
          default: $fatal(1, "unknown item kind %s", kind);
        endcase
        for (int k = 0; k < words; k++) begin
          code = $fscanf(fd, "%h", word);
          if (code != 1) $fatal(1, "bad %s item", kind);
          item.a[k] = word;
        end
        if (slot_ref < 0) schedule(item);
        else if (token == "atb") by_boundary[slot_ref].push_back(item);
        else by_slot[slot_ref].push_back(item);
      end
    end
    $fclose(fd);
    if (end_slot == -2) $fatal(1, "scenario without an end");
  endtask

  // timebase as wci_ctl runs it, with the corrections of the follower
  longint cycle = 0;
  int slot_index = 0;
  int boundary_index = 0;
  int c;
  longint period_index;
  longint boundary_period;
  longint slot_period;
  logic stalled;
  logic fine_waiting;
  logic fine_lengthen;
  logic coarse_waiting;
  longint coarse_period;
  logic [HOP_W-1:0] coarse_samples;
  logic commit_pending;
  wci_bil_cfg_t shadow;
  logic [HOP_W-1:0] shadow_hop;

  // requests and outputs seen in the middle of the cycle
  wci_steer_t steer_seen;
  logic link_bit_seen = 1'b0;
  logic tx_seen = 1'b0;
  logic active_seen = 1'b0;
  wci_steer_t steer_before = '0;
  logic [4:0] events_before = '0;
  longint busy_cycles = 0;
  longint idle_off_cycles = 0;
  int off_settle = 0;

  always @(negedge clk) begin
    logic [4:0] events;
    steer_seen = steer;
    events = {
      status.lock_event,
      status.unlock_event,
      status.conflict_event,
      status.mismatch_event,
      status.discard_event
    };
    if (rst_n) begin
      if (busy) busy_cycles++;
      if ((bin_tx != tx_seen || bin_active != active_seen) && !link_bit_seen) begin
        $error("bin_tx_o or bin_active_o changed after a cycle without a link tick");
      end
      if (bin_tx && !bin_active) $error("bin_tx_o high between messages");
      if ((steer.fine && steer_before.fine) || (steer.coarse && steer_before.coarse)) begin
        $error("steer request high for two cycles");
      end
      if ((events & events_before) != '0) $error("status event high for two cycles");

      // the role is off and every one-cycle output has fallen
      if (cfg.role == 2'd0 || cfg.role == 2'd3) begin
        if (off_settle < 2) off_settle++;
        else if (busy && !tick.commit) $error("busy_o high with the role off");
        else idle_off_cycles++;
      end else begin
        off_settle = 0;
      end
    end
    link_bit_seen = tick.link_bit;
    tx_seen = bin_tx;
    active_seen = bin_active;
    steer_before = steer;
    events_before = events;
  end

  task automatic timebase_reset();
    c = 0;
    period_index = 0;
    boundary_period = FirstBoundaryPeriod;
    slot_period = -1;
    stalled = 1'b0;
    fine_waiting = 1'b0;
    fine_lengthen = 1'b0;
    coarse_waiting = 1'b0;
    coarse_period = -1;
    coarse_samples = '0;
    commit_pending = 1'b0;
    shadow = BIL_CFG_RESET;
    shadow_hop = 6'd8;
    cfg = BIL_CFG_RESET;
    tick = '0;
    tick.hop = 6'd8;
    tick.frame_id = 8'hFF;
    tick.asleep = 1'b1;
    tick.sample = 1'b1;
    tick.link_bit = 1'b1;
    timebase = '0;
    stim_status = '0;
    steer_seen = '0;
  endtask

  // next cycle number, with a waiting fine correction applied at c = 2001
  task automatic advance();
    if (steer_seen.fine && !fine_waiting) begin
      fine_waiting  = 1'b1;
      fine_lengthen = steer_seen.lengthen;
    end
    if (steer_seen.coarse && !coarse_waiting) begin
      coarse_waiting = 1'b1;
      coarse_samples = steer_seen.samples;
      boundary_period += longint'(steer_seen.samples);
      coarse_period = boundary_period;
    end

    if (c == CORRECTION_CYCLE && fine_waiting && fine_lengthen && !stalled) begin
      stalled = 1'b1;
      fine_waiting = 1'b0;
    end else if (c == CORRECTION_CYCLE - 1 && fine_waiting && !fine_lengthen) begin
      c = CORRECTION_CYCLE + 1;
      fine_waiting = 1'b0;
    end else begin
      stalled = 1'b0;
      c++;
      if (c == CYCLES_PER_SAMPLE) begin
        c = 0;
        period_index++;
      end
    end

    tick.link_bit = !stalled && c % LINK_BIT_PERIOD == 0;
    tick.sample = !stalled && c == 0;
    tick.boundary = 1'b0;
    tick.commit = 1'b0;
    tick.slot = 1'b0;
    timebase.cycle = CYCLE_W'(c);
    timebase.coarse = '0;

    if (!stalled && c == BOUNDARY_PHASE && period_index == boundary_period) begin
      tick.boundary = 1'b1;
      if (commit_pending) begin
        tick.commit = 1'b1;
        cfg = shadow;
        tick.hop = shadow_hop;
        commit_pending = 1'b0;
      end
      slot_period = period_index;
      boundary_period = period_index + longint'(tick.hop);
    end
    if (!stalled && c == SLOT_PHASE && period_index == slot_period) begin
      tick.slot = 1'b1;
      if (coarse_waiting && slot_period == coarse_period) begin
        timebase.coarse = coarse_samples;
        coarse_waiting  = 1'b0;
      end
    end
  endtask

  task automatic apply(item_t item);
    case (item.kind)
      ITEM_CFG: begin
        logic [32*BIL_CFG_WORDS-1:0] image;
        for (int k = 0; k < BIL_CFG_WORDS; k++) image[32*k+:32] = item.a[k];
        shadow = wci_bil_cfg_t'(image);
        shadow_hop = item.a[BIL_CFG_WORDS][HOP_W-1:0];
        commit_pending = 1'b1;
      end
      ITEM_STIM: begin
        stim_status.stimulating = item.a[0][0];
        stim_status.lockout = item.a[1][0];
        tick.asleep = item.a[2][0];
      end
      ITEM_BIT: begin
        if (bin_bit.valid) $fatal(1, "two received bits in cycle %0d", cycle);
        bin_bit = '{valid: 1'b1, data: item.a[0][0]};
      end
      default: ;
    endcase
  endtask

  initial begin
    string  scenario;
    longint reset_until;

    if (!$value$plusargs("scenario=%s", scenario)) $fatal(1, "no +scenario");
    read_scenario(scenario);
    timebase_reset();
    bin_bit = '0;

    // a falling edge, so the asynchronous reset acts without a clock
    #1 rst_n = 1'b0;
    repeat (4) begin
      @(posedge clk);
      cycle++;
    end
    #1 rst_n = 1'b1;
    reset_until = -1;

    while (end_cycle < 0 || cycle < end_cycle) begin
      @(posedge clk);
      #1;
      cycle++;
      if (cycle > WatchdogCycles) $fatal(1, "watchdog expired at cycle %0d", cycle);
      bin_bit = '0;

      if (reset_until >= 0) begin
        if (cycle == reset_until) begin
          rst_n = 1'b1;
          reset_until = -1;
          tick.boundary = 1'b0;
        end
      end else begin
        advance();
      end

      if (tick.boundary) begin
        if (by_boundary.exists(boundary_index)) begin
          foreach (by_boundary[boundary_index][k]) begin
            item_t item;
            item = by_boundary[boundary_index][k];
            item.t += cycle;
            schedule(item);
          end
        end
        boundary_index++;
      end
      if (tick.slot) begin
        if (by_slot.exists(slot_index)) begin
          foreach (by_slot[slot_index][k]) begin
            item_t item;
            item = by_slot[slot_index][k];
            item.t += cycle;
            schedule(item);
          end
        end
        if (slot_index == end_slot) end_cycle = cycle + end_delta;
        slot_index++;
      end

      while (timeline.size() != 0 && timeline[0].t <= cycle) begin
        item_t item;
        item = timeline.pop_front();
        if (item.t < cycle) $fatal(1, "scenario item for cycle %0d seen in %0d", item.t, cycle);
        if (item.kind == ITEM_RESET) begin
          rst_n = 1'b0;
          reset_until = cycle + longint'(item.a[0]);
          timebase_reset();
        end else begin
          apply(item);
        end
      end
    end

    $display("bil clock enabled in %0d of %0d cycles, %0d slots, %0d idle cycles with the role off",
             busy_cycles, cycle, slot_index, idle_off_cycles);
    $finish;
  end

endmodule
