// Both benches list their sources in their own make files, so wci_tb includes this file by its path
// from the repository root instead of naming it in either list.
package wci_tb_gates_pkg;

  string gate_names[$];
  longint unsigned gate_edges[$];

  function automatic int add_gate(string name);
    gate_names.push_back(name);
    gate_edges.push_back(0);
    return gate_names.size() - 1;
  endfunction

  function automatic void count_edge(int index);
    if (index >= 0) gate_edges[index]++;
  endfunction

endpackage

module wci_tb_gate_probe (
    input logic gated_clk_i
);

  int index = -1;

  initial index = wci_tb_gates_pkg::add_gate($sformatf("%m"));

  always @(posedge gated_clk_i) wci_tb_gates_pkg::count_edge(index);

endmodule

// the netlist has no wrapper to bind to
`ifndef WCI_GATE_LEVEL
bind wci_clock_gate wci_tb_gate_probe u_edge_probe (.gated_clk_i(gated_clk_o));
`endif
