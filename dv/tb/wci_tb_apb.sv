module wci_tb_apb (
    input  logic        clk_i,
    output logic [15:0] paddr_o,
    output logic        psel_o,
    output logic        penable_o,
    output logic        pwrite_o,
    output logic [31:0] pwdata_o,
    output logic [ 3:0] pstrb_o,
    output logic [ 2:0] pprot_o,
    input  logic [31:0] prdata_i,
    input  logic        pready_i,
    input  logic        pslverr_i
);

  import wci_tb_pkg::*;

  int unsigned timeout_cycles = 200000;
  int unsigned wait_states_max = 0;
  int unsigned transfers = 0;
  int log_fd = 0;
  longint unsigned own_cycle = 0;

  always @(posedge clk_i) own_cycle++;

  initial begin
    paddr_o = '0;
    psel_o = 1'b0;
    penable_o = 1'b0;
    pwrite_o = 1'b0;
    pwdata_o = '0;
    pstrb_o = '0;
    pprot_o = '0;
  end

  // inputs change at the falling edge, ready and response are sampled 1 ns after it
  task automatic transfer(input logic write, input logic [15:0] addr, input logic [31:0] wdata,
                          input logic [3:0] strb, output logic [31:0] rdata, output logic error);
    int unsigned waits;
    psel_o = 1'b1;
    penable_o = 1'b0;
    pwrite_o = write;
    paddr_o = addr;
    pwdata_o = write ? wdata : 32'h0;
    pstrb_o = write ? strb : 4'h0;
    pprot_o = 3'b000;
    @(negedge clk_i);
    penable_o = 1'b1;
    waits = 0;
    #1;
    while (!pready_i) begin
      @(negedge clk_i);
      #1;
      waits++;
      if (waits > timeout_cycles) begin
        fail(
            $sformatf(
            "apb %s 0x%04h: no pready in %0d cycles", write ? "write" : "read", addr, timeout_cycles
            ));
        break;
      end
    end
    rdata = prdata_i;
    error = pslverr_i;
    if (waits > wait_states_max) wait_states_max = waits;
    if ($isunknown(pslverr_i) || (!write && $isunknown(prdata_i))) begin
      fail($sformatf("apb 0x%04h: unknown response", addr));
    end
    @(negedge clk_i);
    psel_o = 1'b0;
    penable_o = 1'b0;
    transfers++;
    if (log_fd != 0) begin
      $fdisplay(log_fd, "%0d %s %04h %08h %h %0d %0d", own_cycle, write ? "w" : "r", addr,
                write ? wdata : rdata, strb, error, waits);
    end
  endtask

  task automatic write(input logic [15:0] addr, input logic [31:0] data, input logic [3:0] strb,
                       input bit expect_error);
    logic [31:0] unused;
    logic error;
    transfer(1'b1, addr, data, strb, unused, error);
    if (error !== expect_error) begin
      fail($sformatf(
           "apb write 0x%04h = 0x%08h strobe %h: pslverr %b, expected %b",
           addr,
           data,
           strb,
           error,
           expect_error
           ));
    end
  endtask

  task automatic read(input logic [15:0] addr, output logic [31:0] data, input bit expect_error);
    logic error;
    transfer(1'b0, addr, 32'h0, 4'h0, data, error);
    if (error !== expect_error) begin
      fail($sformatf("apb read 0x%04h: pslverr %b, expected %b", addr, error, expect_error));
    end
  endtask

endmodule
