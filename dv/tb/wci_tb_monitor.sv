module wci_tb_monitor (
    input logic clk_i
);

  import wci_cfg_pkg::*;
  import wci_pkg::*;
  import wci_tb_pkg::*;

  // u_dut and u_implant are found upwards from the instance, so every processor of a bench can have a
  // monitor of its own, which counts the cycles of its own clock
  int fd = 0;
  longint unsigned own_cycle = 0;
  longint unsigned unit_edges[UNIT_COUNT];
  logic signed [11:0] features_latest[32];
  logic signed [11:0] features_building[32];
  bit features_seen = 1'b0;
  int unsigned plane_order = 0;
  logic rst_q = 1'b0;
  logic frame_start_q = 1'b0;
  logic ready_q = 1'b0;
  logic asleep_q = 1'b1;
  logic [79:0] pdm_bits[MIC_COUNT];
  int unsigned pdm_count = 0;
  logic [ELECTRODE_COUNT-1:0] fault_q = '0;
  logic irq_q = 1'b0;
  wci_aco_cfg_t aco_cfg_q;
  wci_aco_section_cfg_t [1:0] aco_section_q;
  int unsigned tick_count[string];

  always @(posedge clk_i) own_cycle++;

  function automatic int s20(logic [19:0] value);
    return int'($signed(value));
  endfunction

  function automatic int s12(logic [11:0] value);
    return int'($signed(value));
  endfunction

  function automatic void open(string log_dir);
    fd = $fopen({log_dir, "/monitor.log"}, "w");
    if (fd == 0) fail("cannot open monitor.log");
    for (int i = 0; i < UNIT_COUNT; i++) unit_edges[i] = 0;
  endfunction

  function automatic void close();
    if (fd != 0) begin
      log_edges();
      $fdisplay(fd, "%0d END", own_cycle);
      $fclose(fd);
      fd = 0;
    end
  endfunction

  function automatic void mark(string name);
    if (fd != 0) $fdisplay(fd, "%0d MARK %s", own_cycle, name);
  endfunction

  function automatic void log_read(logic [15:0] addr, logic [31:0] data);
    if (fd != 0) $fdisplay(fd, "%0d READ %04h %08h", own_cycle, addr, data);
  endfunction

  function automatic void log_features(string name);
    string text = "";
    for (int i = 0; i < 32; i++) text = {text, $sformatf(" %0d", features_latest[i])};
    if (fd != 0) $fdisplay(fd, "%0d FEATURES %s%s", own_cycle, name, text);
  endfunction

  function automatic void log_edges();
    string text = "";
    for (int i = 0; i < UNIT_COUNT; i++) text = {text, $sformatf(" %0d", unit_edges[i])};
    if (fd != 0) $fdisplay(fd, "%0d EDGES%s", own_cycle, text);
  endfunction

  task automatic wait_tick(string name, int unsigned count);
    int unsigned target;
`ifdef WCI_GATE_LEVEL
    fail($sformatf("wait_tick %s: the netlist has no tick to count", name));
`else
    if (!tick_count.exists(name)) tick_count[name] = 0;
    target = tick_count[name] + count;
    while (tick_count[name] < target) @(negedge clk_i);
`endif
  endtask

  task automatic wait_asleep(logic value, int unsigned timeout);
    int unsigned waited = 0;
`ifdef WCI_GATE_LEVEL
    fail("wait_asleep: the netlist has no tick to watch");
`else
    while (u_tick().asleep !== value) begin
      @(negedge clk_i);
      waited++;
      if (waited > timeout) begin
        fail($sformatf("asleep did not become %b within %0d cycles", value, timeout));
        break;
      end
    end
`endif
  endtask

`ifndef WCI_GATE_LEVEL
  function automatic wci_tick_t u_tick();
    return u_dut.tick;
  endfunction
`endif

  function automatic void count_tick(string name);
    if (!tick_count.exists(name)) tick_count[name] = 0;
    tick_count[name]++;
  endfunction

  // the probes below read nets of the RTL that the netlist does not keep
`ifndef WCI_GATE_LEVEL
  // gated clock edges per unit
  for (genvar unit = 0; unit < UNIT_COUNT; unit++) begin : g_edges
    always @(posedge u_dut.unit_clk[unit]) unit_edges[unit]++;
  end

  // every record is logged in the cycle before the edge that transfers it
  always @(negedge clk_i) begin
    wci_tick_t tick;
    wci_mic_set_t mic_set;
    wci_sample_t sample;
    wci_bin_t bin;
    wci_chan_rec_t chan;
    wci_plane_t plane;
    wci_vote_t vote;
    wci_strategy_t strategy;
    wci_sel_rec_t sel;
    wci_map_rec_t map;
    wci_pulse_rec_t pulse;
    tick = u_dut.tick;
    if (fd != 0) begin
      if (u_dut.rst_n !== rst_q) begin
        $fdisplay(fd, "%0d RST %0d", own_cycle, u_dut.rst_n);
        if (u_dut.rst_n === 1'b1) u_implant.release_cycle = longint'(own_cycle);
      end
      if (u_dut.rst_n === 1'b1) begin
        if (tick.asleep !== asleep_q) $fdisplay(fd, "%0d ASLEEP %0d", own_cycle, tick.asleep);
        if (tick.sample) begin
          count_tick("sample");
          log_edges();
          if (pdm_count == 80)
            $fdisplay(fd, "%0d PDM %020h %020h", own_cycle, pdm_bits[0], pdm_bits[MIC_COUNT-1]);
          pdm_count = 0;
        end
        if (tick.pdm && pdm_count < 80) begin
          for (int mic = 0; mic < MIC_COUNT; mic++)
          pdm_bits[mic] = {pdm_bits[mic][78:0], u_dut.pdm_data_i[mic]};
          pdm_count++;
        end
        if (tick.boundary) begin
          count_tick("boundary");
          $fdisplay(fd, "%0d TICK boundary %0d %0d %0d %0d %0d", own_cycle, tick.frame_start,
                    tick.commit, tick.hop, tick.frame_id, tick.asleep);
        end
        if (tick.frame_start) count_tick("frame_start");
        if (tick.commit) count_tick("commit");
        if (tick.slot) begin
          count_tick("slot");
          $fdisplay(fd, "%0d TICK slot %0d %0d %0d", own_cycle, tick.slot_frame, tick.hop,
                    tick.frame_id);
        end
        if (tick.wake) begin
          count_tick("wake");
          $fdisplay(fd, "%0d TICK wake", own_cycle);
        end
        if (u_dut.mic_set.valid) begin
          mic_set = u_dut.mic_set;
          $fdisplay(fd, "%0d MIC %0d %0d %0d", own_cycle, s20(mic_set.mic[0]), s20(
                    mic_set.mic[MIC_COUNT-1]), s20(mic_set.accessory));
        end
        if (u_dut.aco_cfg !== aco_cfg_q || u_dut.aco_section !== aco_section_q || rst_q !== 1'b1) begin
          $fdisplay(fd, "%0d ACOCFG %016h %040h %040h", own_cycle, u_dut.aco_cfg, u_dut.aco_section[0],
                    u_dut.aco_section[1]);
        end
        if (tick.commit) $fdisplay(fd, "%0d COMMIT", own_cycle);
        if (u_dut.acoustic_sample.valid) begin
          $fdisplay(fd, "%0d ACO %0d", own_cycle, s20(u_dut.acoustic_sample.value));
        end
        if (u_dut.cfg_rsp[UNIT_ACO].ack) begin
          $fdisplay(fd, "%0d ACOTAB %0d %0d %08h %08h %0d", own_cycle, u_dut.cfg_req[UNIT_ACO].addr,
                    u_dut.cfg_req[UNIT_ACO].write, u_dut.cfg_req[UNIT_ACO].wdata,
                    u_dut.cfg_rsp[UNIT_ACO].rdata, u_dut.cfg_rsp[UNIT_ACO].error);
        end
        if (u_dut.sample.valid) begin
          sample = u_dut.sample;
          $fdisplay(fd, "%0d SAMPLE %0d %0d", own_cycle, s20(sample.value), u_dut.wake.above);
        end
        if (u_dut.bin.valid && u_dut.bin_ready) begin
          bin = u_dut.bin;
          $fdisplay(fd, "%0d BIN %0d %0d %0d %0d %0d", own_cycle, bin.index, s20(bin.re), s20(bin.im),
                    bin.shift, bin.last);
        end
        if (u_dut.chan_rec.valid && u_dut.feat_chan_ready && u_dut.sel_chan_ready) begin
          chan = u_dut.chan_rec;
          $fdisplay(fd, "%0d CHAN %0d %0d %0d %0d %0d %0d", own_cycle, chan.channel, chan.broadband,
                    chan.last, chan.level, s12(chan.snr), chan.gained);
        end
        if (u_dut.plane.valid && u_dut.plane_ready) begin
          plane = u_dut.plane;
          $fdisplay(fd, "%0d PLANE %0d %0d %08h", own_cycle, plane.plane, plane.last, plane.bits);
          for (int f = 0; f < 32; f++) begin
            features_building[f][11-plane_order] = plane.bits[f];
          end
          plane_order++;
          if (plane.last) begin
            if (plane_order == 12) begin
              features_latest = features_building;
              features_seen   = 1'b1;
            end else begin
              fail($sformatf("plane stream of %0d planes", plane_order));
            end
            plane_order = 0;
          end
        end
        if (u_dut.vote.valid && u_dut.vote_ready) begin
          vote = u_dut.vote;
          $fdisplay(fd, "%0d VOTE %0d %0d %0d %h", own_cycle, vote.error, vote.winner, vote.bucket,
                    vote.sum);
        end
        if (frame_start_q) begin
          strategy = u_dut.strategy;
          $fdisplay(fd, "%0d STRATEGY %0d %0d %0d %0d", own_cycle, strategy.active, strategy.previous,
                    strategy.fading, strategy.blend);
        end
        if (u_dut.sel_rec.valid && u_dut.sel_rec_ready) begin
          sel = u_dut.sel_rec;
          $fdisplay(fd, "%0d SEL %0d %0d %0d %0d %0d %0d", own_cycle, sel.last, sel.present,
                    sel.channel, sel.level, sel.zc_valid, sel.zc_offset);
        end
        if (u_dut.map_rec.valid && u_dut.map_rec_ready) begin
          map = u_dut.map_rec;
          $fdisplay(fd, "%0d MAP %0d %0d %0d %0d %0d %0d %0d", own_cycle, map.last, map.present,
                    map.channel, map.electrode, map.code, map.zc_valid, map.zc_offset);
        end
        if (u_dut.pulse_rec.valid && u_dut.pulse_rec_ready) begin
          pulse = u_dut.pulse_rec;
          $fdisplay(fd, "%0d PULSE %0d %0d %0d %0d %0d %0d %0d", own_cycle, pulse.last, pulse.present,
                    pulse.electrode, pulse.width, pulse.gap, pulse.code, pulse.offset);
        end
        if (u_dut.link_req.take || u_dut.link_req.drop) begin
          $fdisplay(fd, "%0d LINKREQ %0d %0d %0d %0d", own_cycle, u_dut.link_req.take,
                    u_dut.link_req.drop, u_dut.stim_frame.ready,
                    u_dut.stim_frame.frame_id);
        end
        if (u_dut.stim_frame.ready && !ready_q) begin
          $fdisplay(fd, "%0d READY %0d", own_cycle, u_dut.stim_frame.frame_id);
        end
        for (int unit = 0; unit < UNIT_COUNT; unit++) begin
          if (u_dut.cfg_rsp[unit].ack) begin
            $fdisplay(fd, "%0d CFG %0d %03h %0d %0d", own_cycle, unit, u_dut.cfg_req[unit].addr,
                      u_dut.cfg_req[unit].write, u_dut.cfg_rsp[unit].error);
          end
        end
        if (u_dut.link_status.drop_event) $fdisplay(fd, "%0d DROP", own_cycle);
        if (u_dut.stim_status.violation_event) $fdisplay(fd, "%0d VIOLATION", own_cycle);
        if (u_dut.link_status.fault_event || u_dut.link_status.compliance_event ||
            u_dut.link_status.telemetry_event) begin
          $fdisplay(fd, "%0d LSTAT %0d %0d %0d %0d %h", own_cycle, u_dut.link_status.fault_event,
                    u_dut.link_status.compliance_event, u_dut.link_status.telemetry_event,
                    u_dut.link_status.telemetry_failure, u_dut.link_status.compliance);
        end
        if (u_dut.irq_o !== irq_q) $fdisplay(fd, "%0d IRQ %0d", own_cycle, u_dut.irq_o);
        if (u_dut.electrode_fault !== fault_q) begin
          $fdisplay(fd, "%0d FAULT %h", own_cycle, u_dut.electrode_fault);
        end
      end
    end
    ready_q <= u_dut.stim_frame.ready;
    asleep_q <= (u_dut.rst_n === 1'b1) ? tick.asleep : 1'b1;
    frame_start_q <= u_dut.rst_n === 1'b1 && tick.frame_start;
    rst_q <= u_dut.rst_n;
    fault_q <= u_dut.electrode_fault;
    irq_q <= u_dut.irq_o;
    aco_cfg_q <= u_dut.aco_cfg;
    aco_section_q <= u_dut.aco_section;
  end
`endif

endmodule
