// Makes the beam store of a chain refuse the adaptation ops that the case names
module lbg_tb_force (
    input logic clk,
    input logic rst_n
);
  import lbg_pkg::*;

  // The store decides an op on adapt_op_ok from the clock after the request arrives until it
  // answers. Holding it low over that span refuses the op the way the store refuses any op its
  // state forbids: ok = 0 in the answer and nothing changed. The force is applied and released
  // on falling edges, away from the store's own clock edge, and released by a reset, after
  // which no answer comes. The first refuse_skip matching ops pass, so a case can pick one
  // compile write by its entry.
  for (genvar chain = 0; chain < NumChains; chain++) begin : g_chain
    logic requested;
    logic answered;
    bit   armed = 1'b0;
    bit   forcing = 1'b0;

    assign requested = lbg_tb.u_dut.g_chain[chain].u_chain.u_store.adapt_store_req.valid
        && lbg_tb.u_dut.g_chain[chain].u_chain.u_store.adapt_store_req.op
        == lbg_tb_force_pkg::refuse_op[chain];
    assign answered = lbg_tb.u_dut.g_chain[chain].u_chain.u_store.store_adapt_rsp.valid;

    always @(negedge clk) begin
      if (forcing && (answered || !rst_n)) begin
        release lbg_tb.u_dut.g_chain[chain].u_chain.u_store.adapt_op_ok;
        forcing = 1'b0;
      end
      if (armed && rst_n) begin
        force lbg_tb.u_dut.g_chain[chain].u_chain.u_store.adapt_op_ok = 1'b0;
        forcing = 1'b1;
      end
      armed = 1'b0;
      if (requested && rst_n && lbg_tb_force_pkg::refuse_skip[chain] != 0) begin
        lbg_tb_force_pkg::refuse_skip[chain]--;
      end else if (requested && rst_n && lbg_tb_force_pkg::refuse_left[chain] != 0) begin
        armed = 1'b1;
        lbg_tb_force_pkg::refuse_left[chain]--;
        lbg_tb_force_pkg::refused[chain]++;
      end
    end
  end

endmodule

bind lbg_tb lbg_tb_force u_force (
    .clk  (clk),
    .rst_n(u_pins.rst_n)
);
