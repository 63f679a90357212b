module wci_tb_bil_radio (
    input  logic       clk_a_i,
    input  logic       clk_b_i,
    input  logic       link_bit_a_i,
    input  logic       link_bit_b_i,
    input  logic       tx_a_i,
    input  logic       tx_b_i,
    input  logic       active_a_i,
    input  logic       active_b_i,
    input  logic       locked_a_i,
    input  logic       locked_b_i,
    output logic       strobe_a_o,
    output logic       strobe_b_o,
    output logic       data_a_o,
    output logic       data_b_o
);

  import wci_tb_pkg::*;

  // strobe timing at the receiver, in ps
  localparam real SetupPs = 120_000.0;
  localparam real HighPs = 200_000.0;

  typedef struct {
    real from_ps;
    real to_ps;
    int side;
    int unsigned hits;
  } window_t;

  real latency_ps = 150_000.0;
  window_t losses[$];

  // messages lost to a receiver after its first lock, by receiver
  bit lock_loss[2] = '{1'b0, 1'b0};
  int unsigned lock_skip[2];
  int unsigned lock_count[2];
  bit lock_seen[2] = '{1'b0, 1'b0};
  real lock_ps[2];
  int unsigned lock_skipped[2] = '{0, 0};
  int unsigned lock_lost[2] = '{0, 0};
  window_t bit_errors[$];
  int log_fd = 0;

  // per direction, indexed by the sending side (0 a, 1 b)
  real edge_ps[2];
  logic link_bit_q[2] = '{1'b0, 1'b0};
  logic active_q[2] = '{1'b0, 1'b0};
  real start_ps[2];
  int unsigned sent_bits[2];
  int unsigned delivered_bits[2];
  int unsigned flipped_bits[2];
  bit lost[2];
  bit deaf[2];
  bit cut[2];
  int unsigned messages[2] = '{0, 0};
  int unsigned delivered[2] = '{0, 0};
  int unsigned dropped[2] = '{0, 0};

  // receiver busy since the start of the delivery in progress to it
  bit sending_seen[2] = '{1'b0, 1'b0};

  initial begin
    strobe_a_o = 1'b0;
    strobe_b_o = 1'b0;
    data_a_o   = 1'b0;
    data_b_o   = 1'b0;
  end

  function automatic string side_name(int side);
    return side == 0 ? "a" : "b";
  endfunction

  function automatic int side_index(string name);
    if (name == "a") return 0;
    if (name == "b") return 1;
    fail($sformatf("radio: unknown side %s", name));
    return 0;
  endfunction

  // latency, loss and bit-error windows, one per line
  task automatic load(string file_name);
    int fd;
    string text;
    string kind;
    string side;
    int unsigned skip;
    int unsigned number;
    real from_ps;
    real to_ps;
    int count;
    fd = $fopen(file_name, "r");
    if (fd == 0) begin
      fail($sformatf("radio: cannot open %s", file_name));
      return;
    end
    while ($fgets(text, fd) > 0) begin
      count = $sscanf(text, "%s", kind);
      if (count < 1 || kind.len() == 0 || kind.substr(0, 0) == "#") continue;
      case (kind)
        "latency": count = $sscanf(text, "%s %f", kind, latency_ps);
        "loss": begin
          count = $sscanf(text, "%s %f %f", kind, from_ps, to_ps);
          if (count != 3) fail($sformatf("radio: bad line %s", text));
          losses.push_back('{from_ps, to_ps, 0, 0});
        end
        "bit_errors": begin
          count = $sscanf(text, "%s %s %f %f", kind, side, from_ps, to_ps);
          if (count != 4) fail($sformatf("radio: bad line %s", text));
          bit_errors.push_back('{from_ps, to_ps, side_index(side), 0});
        end
        "loss_after_lock": begin
          count = $sscanf(text, "%s %s %d %d", kind, side, skip, number);
          if (count != 4 || number == 0) fail($sformatf("radio: bad line %s", text));
          lock_loss[side_index(side)] = 1'b1;
          lock_skip[side_index(side)] = skip;
          lock_count[side_index(side)] = number;
        end
        default: fail($sformatf("radio: unknown setting %s", kind));
      endcase
    end
    $fclose(fd);
    if (latency_ps < SetupPs + 20_000.0)
      fail($sformatf("radio: latency of %0.0f ps leaves no setup time", latency_ps));
  endtask

  function automatic bit in_loss(real at_ps);
    foreach (losses[i]) begin
      if (at_ps >= losses[i].from_ps && at_ps < losses[i].to_ps) begin
        losses[i].hits++;
        return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  // skip messages after the lock first, then lose the given number
  function automatic bit lost_after_lock(int receiver);
    if (!lock_loss[receiver] || !lock_seen[receiver]) return 1'b0;
    if (lock_skipped[receiver] < lock_skip[receiver]) begin
      lock_skipped[receiver]++;
      return 1'b0;
    end
    if (lock_lost[receiver] == lock_count[receiver]) return 1'b0;
    lock_lost[receiver]++;
    return 1'b1;
  endfunction

  function automatic bit flip_at(int receiver, real at_ps);
    foreach (bit_errors[i]) begin
      if (bit_errors[i].side == receiver && at_ps >= bit_errors[i].from_ps && at_ps < bit_errors[i].to_ps)
      begin
        bit_errors[i].hits++;
        return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  function automatic logic receiver_active(int receiver);
    return receiver == 0 ? active_a_i : active_b_i;
  endfunction

  task automatic drive(int receiver, logic value, real setup_at_ps);
    #((setup_at_ps - $realtime * 1000.0) / 1000.0);
    if (receiver == 0) data_a_o = value;
    else data_b_o = value;
    #(SetupPs / 1000.0);
    if (receiver == 0) strobe_a_o = 1'b1;
    else strobe_b_o = 1'b1;
    #(HighPs / 1000.0);
    if (receiver == 0) strobe_a_o = 1'b0;
    else strobe_b_o = 1'b0;
  endtask

  // One bit of a message, seen in the first cycle of its tick. The receiver must not have been
  // sending at any time since the delivery began, so a message that meets the receiver's own
  // message is cut there and the bits already delivered stay delivered.
  function automatic void carry(int sender, logic value, real change_ps);
    int receiver = 1 - sender;
    real strobe_ps = change_ps + latency_ps;
    logic sent;
    if (lost[sender] || deaf[sender]) return;
    if (receiver_active(receiver) || sending_seen[receiver]) begin
      if (sent_bits[sender] == 1) deaf[sender] = 1'b1;
      else cut[sender] = 1'b1;
    end
    if (deaf[sender] || cut[sender]) return;
    sent = value;
    if (flip_at(receiver, strobe_ps)) begin
      sent = !value;
      flipped_bits[sender]++;
    end
    delivered_bits[sender]++;
    fork
      drive(receiver, sent, strobe_ps - SetupPs);
    join_none
  endfunction

  function automatic void begin_message(int sender, real change_ps);
    start_ps[sender] = change_ps;
    sent_bits[sender] = 0;
    delivered_bits[sender] = 0;
    flipped_bits[sender] = 0;
    lost[sender] = in_loss(change_ps) || lost_after_lock(1 - sender);
    deaf[sender] = 1'b0;
    cut[sender] = 1'b0;
    sending_seen[1-sender] = 1'b0;
    messages[sender]++;
  endfunction

  function automatic void end_message(int sender);
    string outcome;
    if (lost[sender]) outcome = "lost";
    else if (deaf[sender]) outcome = "deaf";
    else if (cut[sender]) outcome = "cut";
    else outcome = "delivered";
    if (outcome == "delivered") delivered[sender]++;
    else dropped[sender]++;
    if (log_fd != 0) begin
      $fdisplay(log_fd, "%0d %s %s %s %0d %0d %0d", longint'(start_ps[sender]), side_name(sender),
                side_name(1 - sender), outcome, sent_bits[sender], delivered_bits[sender],
                flipped_bits[sender]);
    end
  endfunction

  // a new bit starts in the cycle after a link tick
  task automatic watch(int sender, logic link_bit, logic tx, logic active);
    if ($isunknown({active, tx}))
      fail($sformatf("radio: side %s sends an unknown level", side_name(sender)));
    if (!active && tx === 1'b1) fail($sformatf("radio: bin_tx_o of side %s high while not active",
                                                side_name(sender)));
    if (link_bit_q[sender]) begin
      if (active && !active_q[sender]) begin_message(sender, edge_ps[sender]);
      if (active) begin
        sent_bits[sender]++;
        carry(sender, tx, edge_ps[sender]);
      end
    end
    if (!active && active_q[sender]) end_message(sender);
    if (active) sending_seen[sender] = 1'b1;
    link_bit_q[sender] = link_bit;
    active_q[sender] = active;
  endtask

  always @(posedge clk_a_i) edge_ps[0] = $realtime * 1000.0;
  always @(posedge clk_b_i) edge_ps[1] = $realtime * 1000.0;
  // first lock of each side, which arms its loss after lock
  function automatic void watch_lock(int side, logic locked);
    if (locked === 1'b1 && !lock_seen[side]) begin
      lock_seen[side] = 1'b1;
      lock_ps[side] = $realtime * 1000.0;
      if (log_fd != 0 && lock_loss[side])
        $fdisplay(log_fd, "%0d %s lock", longint'(lock_ps[side]), side_name(side));
    end
  endfunction

  always @(negedge clk_a_i) watch_lock(0, locked_a_i);
  always @(negedge clk_b_i) watch_lock(1, locked_b_i);
  always @(negedge clk_a_i) watch(0, link_bit_a_i, tx_a_i, active_a_i);
  always @(negedge clk_b_i) watch(1, link_bit_b_i, tx_b_i, active_b_i);

  // every disturbance window must have met a message or a bit
  function automatic void report();
    for (int side = 0; side < 2; side++) begin
      $display("radio: %0d messages from %s, %0d delivered, %0d dropped", messages[side],
               side_name(side), delivered[side], dropped[side]);
    end
    foreach (losses[i]) begin
      if (losses[i].hits == 0)
        fail($sformatf("radio: no message started in the loss window at %0.0f ps", losses[i].from_ps));
    end
    for (int side = 0; side < 2; side++) begin
      if (lock_loss[side] && lock_lost[side] != lock_count[side])
        fail($sformatf("radio: %0d of %0d messages to side %s lost after its lock", lock_lost[side],
                       lock_count[side], side_name(side)));
    end
    foreach (bit_errors[i]) begin
      if (bit_errors[i].hits == 0)
        fail($sformatf("radio: no bit flipped in the bit-error window at %0.0f ps",
                       bit_errors[i].from_ps));
    end
  endfunction

endmodule
