module wci_tb_trace #(
    parameter int STRATEGY_W = 3
) (
    input logic                  clk_i,
    input logic [          15:0] paddr_i,
    input logic                  psel_i,
    input logic                  penable_i,
    input logic                  pwrite_i,
    input logic [          31:0] prdata_i,
    input logic                  pready_i,
    input logic                  pslverr_i,
    input logic                  pdm_clk_i,
    input logic                  tdm_bclk_i,
    input logic                  tdm_fsync_i,
    input logic                  link_data_i,
    input logic                  link_active_i,
    input logic                  rcv_data_i,
    input logic                  rcv_en_i,
    input logic                  irq_i,
    input logic                  status_asleep_i,
    input logic                  status_stimulating_i,
    input logic                  status_lockout_i,
    input logic [STRATEGY_W-1:0] status_strategy_i
);

  typedef struct packed {
    logic pdm_clk;
    logic tdm_bclk;
    logic tdm_fsync;
    logic link_data;
    logic link_active;
    logic rcv_data;
    logic rcv_en;
    logic irq;
    logic asleep;
    logic stimulating;
    logic lockout;
    logic [STRATEGY_W-1:0] strategy;
  } levels_t;

  int fd = 0;
  longint unsigned cycle_count = 0;
  bit first_line = 1'b1;
  levels_t levels_q;

  initial begin
    string file_name;
    if ($value$plusargs("port_trace=%s", file_name)) begin
      fd = $fopen(file_name, "w");
      if (fd == 0) $fatal(1, "cannot open port trace %s", file_name);
    end
  end

  function automatic void close();
    if (fd != 0) begin
      $fdisplay(fd, "%0d END", cycle_count);
      $fclose(fd);
      fd = 0;
    end
  endfunction

  function automatic string field(string name, logic [31:0] value, logic [31:0] previous);
    if (first_line || value !== previous) return $sformatf(" %s=%0h", name, value);
    return "";
  endfunction

  // sampled at the rising edge, when an APB transfer completes
  always @(posedge clk_i) begin
    levels_t levels;
    string text;
    logic transfer;
    cycle_count++;
    if (fd != 0) begin
      levels = '{
          pdm_clk: pdm_clk_i,
          tdm_bclk: tdm_bclk_i,
          tdm_fsync: tdm_fsync_i,
          link_data: link_data_i,
          link_active: link_active_i,
          rcv_data: rcv_data_i,
          rcv_en: rcv_en_i,
          irq: irq_i,
          asleep: status_asleep_i,
          stimulating: status_stimulating_i,
          lockout: status_lockout_i,
          strategy: status_strategy_i
      };
      transfer = psel_i && penable_i && pready_i;
      if (first_line || transfer || levels !== levels_q) begin
        text = {
          field("pdm_clk", 32'(levels.pdm_clk), 32'(levels_q.pdm_clk)),
          field("bclk", 32'(levels.tdm_bclk), 32'(levels_q.tdm_bclk)),
          field("fsync", 32'(levels.tdm_fsync), 32'(levels_q.tdm_fsync)),
          field("link_data", 32'(levels.link_data), 32'(levels_q.link_data)),
          field("link_active", 32'(levels.link_active), 32'(levels_q.link_active)),
          field("rcv_data", 32'(levels.rcv_data), 32'(levels_q.rcv_data)),
          field("rcv_en", 32'(levels.rcv_en), 32'(levels_q.rcv_en)),
          field("irq", 32'(levels.irq), 32'(levels_q.irq)),
          field("asleep", 32'(levels.asleep), 32'(levels_q.asleep)),
          field("stimulating", 32'(levels.stimulating), 32'(levels_q.stimulating)),
          field("lockout", 32'(levels.lockout), 32'(levels_q.lockout)),
          field("strategy", 32'(levels.strategy), 32'(levels_q.strategy))
        };
        if (transfer && pwrite_i) text = {text, $sformatf(" write.%04h=%0h", paddr_i, pslverr_i)};
        if (transfer && !pwrite_i)
          text = {text, $sformatf(" read.%04h=%08h/%0h", paddr_i, prdata_i, pslverr_i)};
        $fdisplay(fd, "%0d%s", cycle_count, text);
        first_line = 1'b0;
      end
      levels_q = levels;
    end
  end

  final close();

endmodule
