// APB4 slave protocol and window bus checks for lbg_regs
module lbg_apb_chk #(
    parameter int unsigned WinMaxLatency = 256,
    parameter int unsigned MaxWaitStates = WinMaxLatency + 1
) (
    input logic                                              clk,
    // The flops reset asynchronously and the properties are disabled by the same reset
    /* verilator lint_off SYNCASYNCNET */
    input logic                                              rst_n,
    /* verilator lint_on SYNCASYNCNET */
    input logic                  [lbg_pkg::ApbAddrWidth-1:0] paddr,
    input logic                                              psel,
    input logic                                              penable,
    input logic                                              pwrite,
    input logic                  [                     31:0] pwdata,
    input logic                  [                      3:0] pstrb,
    input logic                  [                     31:0] prdata,
    input logic                                              pready,
    input logic                                              pslverr,
    input lbg_pkg::lbg_win_req_t [   lbg_pkg::NumChains-1:0] regs_chain_win_req,
    input lbg_pkg::lbg_win_rsp_t [   lbg_pkg::NumChains-1:0] chain_regs_win_rsp,
    input lbg_pkg::lbg_win_req_t                             regs_capture_win_req,
    input lbg_pkg::lbg_win_rsp_t                             capture_regs_win_rsp,
    input lbg_pkg::lbg_win_req_t                             regs_adapt_win_req,
    input lbg_pkg::lbg_win_rsp_t                             adapt_regs_win_rsp
);

  import lbg_pkg::*;

  localparam int unsigned NumTargets = NumChains + 2;
  localparam int unsigned CountWidth = $clog2(MaxWaitStates + 2) + 1;

  lbg_win_req_t [NumTargets-1:0] req;
  lbg_win_rsp_t [NumTargets-1:0] rsp;
  logic         [NumTargets-1:0] req_valid;
  logic         [NumTargets-1:0] rsp_valid;
  // The checks read only some fields of the selected request and response
  /* verilator lint_off UNUSEDSIGNAL */
  lbg_win_req_t                  req_any;
  lbg_win_rsp_t                  rsp_any;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                          access;
  logic         [CountWidth-1:0] wait_q;
  logic                          outstanding_q;
  logic         [NumTargets-1:0] target_q;
  logic         [CountWidth-1:0] latency_q;

  always_comb begin
    req = {regs_adapt_win_req, regs_capture_win_req, regs_chain_win_req};
    rsp = {adapt_regs_win_rsp, capture_regs_win_rsp, chain_regs_win_rsp};
    req_any = '0;
    rsp_any = '0;
    for (int t = 0; t < NumTargets; t++) begin
      req_valid[t] = req[t].valid;
      rsp_valid[t] = rsp[t].valid;
      if (req[t].valid) begin
        req_any = req[t];
      end
      if (rsp[t].valid) begin
        rsp_any = rsp[t];
      end
    end
  end

  assign access = psel && penable;

  // Wait states of the current transfer
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wait_q <= '0;
    end else if (access && !pready) begin
      wait_q <= wait_q + 1'b1;
    end else begin
      wait_q <= '0;
    end
  end

  // Outstanding window access
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      outstanding_q <= 1'b0;
      target_q <= '0;
      latency_q <= '0;
    end else if (|req_valid) begin
      outstanding_q <= 1'b1;
      target_q <= req_valid;
      latency_q <= '0;
    end else if (|(rsp_valid & target_q) && outstanding_q) begin
      outstanding_q <= 1'b0;
      target_q <= '0;
    end else if (outstanding_q) begin
      latency_q <= latency_q + 1'b1;
    end
  end

  // Master side
  master_setup_then_access :
  assume property (@(posedge clk) disable iff (!rst_n) psel && !penable |=> psel && penable);

  master_enable_needs_select :
  assume property (@(posedge clk) disable iff (!rst_n) penable |-> psel);

  master_stable_after_setup :
  assume property (@(posedge clk) disable iff (!rst_n) psel && !penable |=> $stable(
      paddr
  ) && $stable(
      pwrite
  ) && $stable(
      pwdata
  ) && $stable(
      pstrb
  ));

  master_stable_while_waiting :
  assume property (@(posedge clk) disable iff (!rst_n) access && !pready |=> access && $stable(
      paddr
  ) && $stable(
      pwrite
  ) && $stable(
      pwdata
  ) && $stable(
      pstrb
  ));

  master_enable_drops_after_completion :
  assume property (@(posedge clk) disable iff (!rst_n) access && pready |=> !penable);

  // Slave side
  slave_known_outputs :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown({pready, pslverr, prdata}));

  slave_ready_in_access_phase :
  assert property (@(posedge clk) disable iff (!rst_n) pready |-> access);

  slave_error_with_ready :
  assert property (@(posedge clk) disable iff (!rst_n) pslverr |-> pready);

  slave_data_only_on_read_completion :
  assert property (@(posedge clk) disable iff (!rst_n) prdata != '0 |-> pready && !pwrite);

  slave_completes_within_bound :
  assert property (@(posedge clk) disable iff (!rst_n)
      access && !pready |-> 32'(wait_q) < MaxWaitStates);

  // Window requests
  window_one_target :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(req_valid));

  window_request_one_clock :
  assert property (@(posedge clk) disable iff (!rst_n) |req_valid |=> ~|req_valid);

  window_one_outstanding :
  assert property (@(posedge clk) disable iff (!rst_n) |req_valid |-> !outstanding_q);

  window_request_on_first_access_cycle :
  assert property (@(posedge clk) disable iff (!rst_n)
      |req_valid |-> access && !pready && wait_q == '0);

  window_request_matches_transfer :
  assert property (@(posedge clk) disable iff (!rst_n)
      |req_valid |-> req_any.addr == paddr && req_any.write == pwrite &&
      (!pwrite || (req_any.wdata == pwdata && pstrb == '1)));

  window_response_completes :
  assert property (@(posedge clk) disable iff (!rst_n)
      outstanding_q && |(rsp_valid & target_q) |=> pready && pslverr == $past(
      rsp_any.err
  ) && (pwrite || prdata == $past(
      rsp_any.rdata
  )));

  window_idle_without_access :
  assert property (@(posedge clk) disable iff (!rst_n) outstanding_q |-> access && !pready);

  // Window units
  unit_answers_outstanding_request :
  assume property (@(posedge clk) disable iff (!rst_n)
      (rsp_valid & ~(outstanding_q ? target_q : '0)) == '0);

  unit_answers_within_bound :
  assume property (@(posedge clk) disable iff (!rst_n)
      outstanding_q |-> 32'(latency_q) < WinMaxLatency);

endmodule
