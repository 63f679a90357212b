`timescale 1ns / 1ps

// Writes the bil event log of one processor side from the ports of its wci_bil. Signals are
// sampled at the falling edge of the ungated clock, in the middle of the cycle.
module wci_bil_logger
  import wci_cfg_pkg::*;
  import wci_pkg::*;
#(
    parameter string LogArg = "bil_log"
) (
    input logic             clk_i,
    input logic             rst_ni,
    input wci_tick_t        tick_i,
    input wci_timebase_t    timebase_i,
    input wci_bil_cfg_t     cfg_i,
    input wci_stim_status_t stim_status_i,
    input wci_bt_bit_t      bin_bit_i,
    input logic             bin_tx_i,
    input logic             bin_active_i,
    input wci_steer_t       steer_i,
    input wci_bil_status_t  status_i
);

  int fd = 0;
  longint unsigned edges = 0;
  realtime edge_time = 0.0;

  initial begin
    string path;
    if ($value$plusargs({LogArg, "=%s"}, path)) begin
      fd = $fopen(path, "w");
      if (fd == 0) $fatal(1, "cannot open %s", path);
    end
  end

  final if (fd != 0) $fclose(fd);

  always @(posedge clk_i) begin
    edges++;
    edge_time = $realtime;
  end

  // state carried from cycle to cycle
  logic in_reset = 1'b0;
  logic first = 1'b1;
  logic slot_seen = 1'b0;
  longint samples = 0;
  longint tick_position = -1;
  longint start_position = -1;
  logic active_before = 1'b0;
  string tx_bits;
  logic [$bits(wci_bil_cfg_t)+HOP_W-1:0] cfg_before;
  logic [1+2*BIL_ERROR_W-1:0] status_before;
  wci_bil_peer_t peer_before;
  logic [2:0] stim_before;

  function automatic string line_head();
    return $sformatf("%0d %0d", edges, longint'(edge_time / 1ps));
  endfunction

  always @(negedge clk_i) begin
    if (fd != 0) begin
      if (!rst_ni) begin
        if (!in_reset) $fdisplay(fd, "%s reset 1", line_head());
        in_reset = 1'b1;
        slot_seen = 1'b0;
        samples = 0;
        tick_position = -1;
        active_before = 1'b0;
      end else begin
        longint position;
        logic [$bits(wci_bil_cfg_t)+HOP_W-1:0] cfg_now;
        logic [1+2*BIL_ERROR_W-1:0] status_now;
        logic [2:0] stim_now;
        int offset, phase_error, freq;

        // signed fields through int, so the display extends their sign
        offset = cfg_i.offset;
        phase_error = status_i.phase_error;
        freq = status_i.freq;

        if (in_reset) $fdisplay(fd, "%s reset 0", line_head());

        // position of this cycle
        if (tick_i.slot) begin
          slot_seen = 1'b1;
          samples   = 0;
        end else if (tick_i.sample) begin
          samples++;
        end
        position = slot_seen ? 4000 * samples + longint'(timebase_i.cycle) - SLOT_PHASE : -1;

        cfg_now  = {cfg_i, tick_i.hop};
        if (first || in_reset || cfg_now != cfg_before) begin
          $fdisplay(fd, "%s cfg %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d", line_head(),
                    cfg_i.role, cfg_i.interval, offset, cfg_i.latency, cfg_i.lock_window,
                    cfg_i.unlock_window, cfg_i.kp_shift, cfg_i.ki_shift, cfg_i.lock_count,
                    cfg_i.loss_count, cfg_i.settle_window, tick_i.hop);
        end
        if (tick_i.slot) begin
          $fdisplay(fd, "%s slot %0d %0d", line_head(), timebase_i.coarse, tick_i.hop);
        end
        if (tick_i.sample) $fdisplay(fd, "%s sample", line_head());
        if (bin_bit_i.valid) begin
          $fdisplay(fd, "%s bit %0d %0d", line_head(), bin_bit_i.data, position);
        end
        if (steer_i.fine) begin
          $fdisplay(fd, "%s fine %s", line_head(), steer_i.lengthen ? "+1" : "-1");
        end
        if (steer_i.coarse) $fdisplay(fd, "%s coarse %0d", line_head(), steer_i.samples);
        if (status_i.lock_event) $fdisplay(fd, "%s event lock", line_head());
        if (status_i.unlock_event) $fdisplay(fd, "%s event unlock", line_head());
        if (status_i.conflict_event) $fdisplay(fd, "%s event conflict", line_head());
        if (status_i.mismatch_event) $fdisplay(fd, "%s event mismatch", line_head());
        if (status_i.discard_event) $fdisplay(fd, "%s event discard", line_head());

        status_now = {status_i.locked, status_i.phase_error, status_i.freq};
        if (first || in_reset || status_now != status_before) begin
          $fdisplay(fd, "%s status %0d %0d %0d", line_head(), status_i.locked, phase_error, freq);
        end
        if (!first && !in_reset && status_i.peer != peer_before) begin
          $fdisplay(fd, "%s peer %0d %0d %0d %0d %0d", line_head(), status_i.peer.valid,
                    status_i.peer.role, status_i.peer.hop, status_i.peer.slot,
                    status_i.peer.status);
        end

        // message on bin_tx, bit j is on the line in the link tick cycle that ends it
        if (bin_active_i && !active_before) begin
          start_position = tick_position;
          tx_bits = "";
        end
        if (bin_active_i && tick_i.link_bit) tx_bits = {tx_bits, bin_tx_i ? "1" : "0"};
        if (!bin_active_i && active_before) begin
          $fdisplay(fd, "%s tx %0d %s", line_head(), start_position, tx_bits);
        end
        if (tick_i.link_bit) tick_position = position;
        active_before = bin_active_i;

        stim_now = {stim_status_i.stimulating, stim_status_i.lockout, tick_i.asleep};
        if (first || in_reset || stim_now != stim_before) begin
          $fdisplay(fd, "%s stim %0d %0d %0d", line_head(), stim_status_i.stimulating,
                    stim_status_i.lockout, tick_i.asleep);
        end

        cfg_before = cfg_now;
        status_before = status_now;
        peer_before = status_i.peer;
        stim_before = stim_now;
        in_reset = 1'b0;
        first = 1'b0;
      end
    end
  end

endmodule
