// Beam-store port of one chain, shared by the LUT compiler and the control's table ops
//
// The store takes one request at a time. We keep the compiler's one-clock request until the
// port is free, send it ahead of a waiting control op, and route every answer back to the
// unit whose request it was. Requests leave from a flop.
module lbg_adapt_store_arb
  import lbg_pkg::*;
  import lbg_adapt_ctrl_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input  lbg_store_req_t compiler_arb_req,
    output lbg_store_rsp_t arb_compiler_rsp,

    input  lbg_ctrl_op_t   ctrl_arb_op,
    output logic           arb_ctrl_taken,
    output lbg_store_rsp_t arb_ctrl_rsp,

    output lbg_store_req_t arb_store_req,
    input  lbg_store_rsp_t store_arb_rsp
);

  lbg_store_req_t compiler_pending_q;
  lbg_store_req_t req_q;
  logic           outstanding_q;
  logic           owner_ctrl_q;
  logic           send_compiler;
  logic           send_ctrl;

  assign send_compiler = !outstanding_q && !req_q.valid && compiler_pending_q.valid;
  assign send_ctrl = !outstanding_q && !req_q.valid && !compiler_pending_q.valid
      && ctrl_arb_op.valid;
  assign arb_ctrl_taken = send_ctrl;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      compiler_pending_q <= '0;
      req_q <= '0;
      outstanding_q <= 1'b0;
      owner_ctrl_q <= 1'b0;
    end else begin
      req_q.valid <= 1'b0;
      if (compiler_arb_req.valid) begin
        compiler_pending_q <= compiler_arb_req;
      end else if (send_compiler) begin
        compiler_pending_q.valid <= 1'b0;
      end

      if (send_compiler) begin
        req_q <= compiler_pending_q;
        owner_ctrl_q <= 1'b0;
        outstanding_q <= 1'b1;
      end else if (send_ctrl) begin
        req_q.valid <= 1'b1;
        req_q.op <= ctrl_arb_op.op;
        req_q.beam <= ctrl_arb_op.beam;
        req_q.slot <= ctrl_arb_op.slot;
        req_q.entry <= '0;
        req_q.wdata <= '0;
        owner_ctrl_q <= 1'b1;
        outstanding_q <= 1'b1;
      end else if (store_arb_rsp.valid) begin
        outstanding_q <= 1'b0;
      end
    end
  end

  assign arb_store_req = req_q;

  // The chain of an op picked this port
  lbg_chain_id_t unused_chain;
  assign unused_chain = ctrl_arb_op.chain;

  always_comb begin
    arb_compiler_rsp = store_arb_rsp;
    arb_compiler_rsp.valid = store_arb_rsp.valid && outstanding_q && !owner_ctrl_q;
    arb_ctrl_rsp = store_arb_rsp;
    arb_ctrl_rsp.valid = store_arb_rsp.valid && outstanding_q && owner_ctrl_q;
  end

endmodule
