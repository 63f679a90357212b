module wci_tb_rcv #(
    parameter bit HAS_XM = 1'b0
) (
    input logic clk_i,
    input logic rst_ni,
    input logic pdm_clk_i,
    input logic tick_i,
    input logic rcv_data_i,
    input logic rcv_en_i,
    input logic [15:0] xm_i
);

  import wci_tb_pkg::*;

  localparam int unsigned TickCycles = 50;
  localparam int unsigned SampleTicks = 80;
  localparam int unsigned PinDelay = TickCycles / 2;

  int fd = 0;
  longint unsigned own_cycle = 0;

  // ticks of the current group, each with the pin levels half a PDM period after it
  longint unsigned group_start = 0;
  int unsigned group_count = 0;
  logic [SampleTicks-1:0] group_en;
  logic [SampleTicks-1:0] group_data;
  logic [16*SampleTicks-1:0] group_xm;
  longint unsigned pending[$];
  logic [15:0] pending_xm[$];
  longint unsigned last_tick = 0;
  longint unsigned latest_tick = 0;

  logic pdm_clk_q = 1'b0;
  logic rcv_data_q = 1'b0;
  logic rcv_en_q = 1'b0;
  logic rst_q = 1'b0;
  longint unsigned ticks = 0;
  longint unsigned ticks_on = 0;
  longint unsigned ones = 0;
  longint unsigned tick_mismatches = 0;
  int unsigned change_offsets[int unsigned];

  always @(posedge clk_i) own_cycle++;

  function automatic void open(string log_dir);
    fd = $fopen({log_dir, "/rcv.log"}, "w");
    if (fd == 0) fail("rcv: cannot open rcv.log");
  endfunction

  function automatic void flush();
    if (fd != 0 && group_count > 0) begin
      if (HAS_XM)
        $fdisplay(fd, "%0d T %0d %h %h %h", group_start, group_count, group_en >> (SampleTicks - group_count),
                  group_data >> (SampleTicks - group_count), group_xm >> (16 * (SampleTicks - group_count)));
      else
        $fdisplay(fd, "%0d T %0d %h %h", group_start, group_count, group_en >> (SampleTicks - group_count),
                  group_data >> (SampleTicks - group_count));
    end
    group_count = 0;
  endfunction

  function automatic void record(longint unsigned tick_cycle, logic en, logic data, logic [15:0] xm);
    if (group_count > 0 && (group_count == SampleTicks || tick_cycle != last_tick + TickCycles)) flush();
    if (group_count == 0) begin
      group_start = tick_cycle;
      group_en = '0;
      group_data = '0;
      group_xm = '0;
    end
    group_en[SampleTicks-1-group_count] = en;
    group_data[SampleTicks-1-group_count] = data;
    group_xm[16*(SampleTicks-1-group_count)+:16] = xm;
    group_count++;
    last_tick = tick_cycle;
    ticks++;
    ticks_on += en;
    ones += data;
  endfunction

  function automatic void close();
    string text = "";
    flush();
    foreach (change_offsets[offset]) text = {text, $sformatf(" %0d:%0d", offset, change_offsets[offset])};
    if (fd != 0) begin
      $fdisplay(fd, "%0d END %0d %0d %0d%s", own_cycle, ticks, ticks_on, ones, text);
      $fclose(fd);
      fd = 0;
    end
  endfunction

  // The pins are registered, so a level seen half a PDM period after a tick is the one that tick
  // produced, whichever edge around the tick loads it.
  always @(negedge clk_i) begin
    logic tick_pin;
    int unsigned offset;
    tick_pin = pdm_clk_q && !pdm_clk_i;
    if (rst_ni !== 1'b1) begin
      if (rcv_data_i !== 1'b0 || rcv_en_i !== 1'b0)
        fail($sformatf("rcv: pins data %b en %b in reset", rcv_data_i, rcv_en_i));
      if (rst_q === 1'b1) begin
        flush();
        pending.delete();
        pending_xm.delete();
        if (fd != 0) $fdisplay(fd, "%0d R 0", own_cycle);
      end
    end else begin
      if (rst_q !== 1'b1 && fd != 0) $fdisplay(fd, "%0d R 1", own_cycle);
      if ($isunknown({rcv_data_i, rcv_en_i}))
        fail($sformatf("rcv: pins unknown: data %b en %b", rcv_data_i, rcv_en_i));
      else if (rcv_data_i && !rcv_en_i) fail("rcv: rcv_data_o high while rcv_en_o is low");
      if (tick_i !== tick_pin && tick_mismatches++ == 0)
        fail($sformatf("rcv: PDM tick %b, but the falling pdm_clk_o edge gives %b", tick_i, tick_pin));
      if (pending.size() > 0 && pending[0] + PinDelay == own_cycle) begin
        record(pending[0], rcv_en_i, rcv_data_i, pending_xm[0]);
        void'(pending.pop_front());
        void'(pending_xm.pop_front());
      end
      if (tick_i === 1'b1) begin
        pending.push_back(own_cycle);
        pending_xm.push_back(xm_i);
        latest_tick = own_cycle;
      end
      if (rst_q === 1'b1 && {rcv_data_i, rcv_en_i} !== {rcv_data_q, rcv_en_q}) begin
        offset = int'((own_cycle - latest_tick) % TickCycles);
        if (change_offsets.exists(offset)) change_offsets[offset]++;
        else change_offsets[offset] = 1;
      end
    end
    pdm_clk_q <= pdm_clk_i;
    rcv_data_q <= rcv_data_i;
    rcv_en_q <= rcv_en_i;
    rst_q <= rst_ni;
  end

  // reset takes both pins low without a clock edge
  always @(negedge rst_ni) begin
    #1;
    if (rcv_data_i !== 1'b0 || rcv_en_i !== 1'b0)
      fail($sformatf("rcv: pins data %b en %b 1 ns after rst_ni fell", rcv_data_i, rcv_en_i));
  end

endmodule
