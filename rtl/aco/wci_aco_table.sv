`include "wci_assert.svh"

module wci_aco_table
  import wci_cfg_pkg::*;
  import wci_pkg::*;
(
    input  logic                                        clk_i,
    // the assertions sample the reset in disable iff, which is not a synchronous use
    /* verilator lint_off SYNCASYNCNET */
    input  logic                                        rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    input  logic                                        commit_i,
    input  logic                                        load_i,
    input  wci_cfg_req_t                                cfg_req_i,
    output wci_cfg_rsp_t                                cfg_rsp_o,
    input  logic         [$clog2(ACO_GAIN_ENTRIES)-1:0] low_index_i,
    input  logic         [$clog2(ACO_GAIN_ENTRIES)-1:0] high_index_i,
    output logic         [              ACO_GAIN_W-1:0] low_o,
    output logic         [              ACO_GAIN_W-1:0] high_o,
    output logic                                        swap_pending_o
);

  localparam int unsigned IndexW = $clog2(ACO_GAIN_ENTRIES);

  logic [ACO_GAIN_W-1:0] pending_q[ACO_GAIN_ENTRIES];
  logic [ACO_GAIN_W-1:0] active_q[ACO_GAIN_ENTRIES];
  logic [ACO_GAIN_ENTRIES-1:0] pending_clk;
  logic active_clk;

  logic access;
  logic write_now;
  logic in_range;
  logic ack_q;
  logic error_q;
  logic [APB_DATA_W-1:0] rdata_q;
  logic [IndexW-1:0] row_addr;
  logic written_q;
  logic swap_q;

  // one access per request, the held request is not repeated
  assign access = cfg_req_i.valid && !ack_q;
  assign in_range = cfg_req_i.addr < CFG_ADDR_W'(ACO_GAIN_ENTRIES);
  assign row_addr = cfg_req_i.addr[IndexW-1:0];

  // write in the ack cycle, so a commit in that cycle still sees the flag as before the write
  assign write_now = ack_q && cfg_req_i.valid && cfg_req_i.write && in_range;

  // pending copy, one gate per row
  for (genvar row = 0; row < ACO_GAIN_ENTRIES; row++) begin : g_pending
    wci_clock_gate u_gate (
        .clk_i        (clk_i),
        .enable_i     (write_now && row_addr == IndexW'(row)),
        .test_enable_i(1'b0),
        .gated_clk_o  (pending_clk[row])
    );

    logic [ACO_GAIN_W-1:0] row_q;

    always_ff @(posedge pending_clk[row] or negedge rst_ni) begin
      if (!rst_ni) begin
        row_q <= ACO_GAIN_RESET;
      end else begin
        row_q <= cfg_req_i.wdata[ACO_GAIN_W-1:0];
      end
    end

    assign pending_q[row] = row_q;
  end

  // active copy, clocked only by a load
  wci_clock_gate u_active_gate (
      .clk_i        (clk_i),
      .enable_i     (load_i),
      .test_enable_i(1'b0),
      .gated_clk_o  (active_clk)
  );

  always_ff @(posedge active_clk or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int row = 0; row < ACO_GAIN_ENTRIES; row++) begin
        active_q[row] <= ACO_GAIN_RESET;
      end
    end else begin
      active_q <= pending_q;
    end
  end

  // swap request: a write, then a commit
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      written_q <= 1'b0;
      swap_q    <= 1'b0;
    end else begin
      written_q <= write_now || (written_q && !commit_i && !load_i);
      swap_q    <= (swap_q || (commit_i && written_q)) && !load_i;
    end
  end

  // response
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ack_q   <= 1'b0;
      error_q <= 1'b0;
      rdata_q <= '0;
    end else begin
      ack_q   <= access;
      error_q <= access && !in_range;
      rdata_q <= '0;
      if (access && !cfg_req_i.write && in_range) begin
        rdata_q[ACO_GAIN_W-1:0] <= pending_q[row_addr];
      end
    end
  end

  assign cfg_rsp_o.ack = ack_q;
  assign cfg_rsp_o.error = error_q;
  assign cfg_rsp_o.rdata = rdata_q;

  assign low_o = active_q[low_index_i];
  assign high_o = active_q[high_index_i];
  assign swap_pending_o = swap_q;

  // only the low half of the write data is kept
  logic unused_wdata;
  assign unused_wdata = ^cfg_req_i.wdata[APB_DATA_W-1:ACO_GAIN_W];

  // configuration bus
  `WCI_ASSERT_HANDSHAKE(request_held_a, cfg_req_i.valid, cfg_rsp_o.ack, cfg_req_i, clk_i, rst_ni)
  `WCI_ASSERT_NEVER(ack_without_request_a, cfg_rsp_o.ack && !cfg_req_i.valid, clk_i, rst_ni)
  `WCI_ASSERT(ack_single_a, cfg_rsp_o.ack |=> !cfg_rsp_o.ack, clk_i, rst_ni)
  `WCI_ASSERT_KNOWN(rsp_known_a, cfg_rsp_o, clk_i, rst_ni)
  `WCI_ASSERT_NEVER(error_without_ack_a, error_q && !ack_q, clk_i, rst_ni)

  // swap request
  `WCI_ASSERT(swap_after_commit_a, !swap_q || $past(swap_q) || $past(commit_i), clk_i, rst_ni)
  `WCI_ASSERT_KNOWN(swap_known_a, swap_q, clk_i, rst_ni)

endmodule
