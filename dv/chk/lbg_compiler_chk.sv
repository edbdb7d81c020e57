// LUT compiler: FMA issue rules, store port discipline, entry order and coefficient hold
module lbg_compiler_chk
  import lbg_pkg::*;
  import lbg_adapt_pkg::*;
(
    input logic                               clk,
    input logic                               rst_n,
    input logic                               adapt_compiler_start,
    input lbg_cfp32_t                         solver_compiler_coef[NumBasis],
    input logic           [LutIndexWidth-1:0] accum_compiler_k_max,
    input lbg_fma_req_t                       compiler_fma_req,
    input lbg_fma_rsp_t                       fma_compiler_rsp,
    input lbg_store_req_t                     compiler_store_req,
    input lbg_store_rsp_t                     store_compiler_rsp,
    input logic                               compiler_adapt_busy,
    input logic                               compiler_adapt_done,
    input logic                               compiler_adapt_error
);

  localparam int unsigned Chains = 2 * NumBranches;
  localparam int unsigned ChainWidth = $clog2(Chains);
  localparam int unsigned StepWidth = 3;
  localparam int unsigned NoStep = 7;

  // Requests only while busy
  fma_while_busy :
  assert property (@(posedge clk) disable iff (!rst_n)
      compiler_fma_req.valid |-> compiler_adapt_busy)
  else $error("lbg_lut_compiler: FMA request while idle");

  store_while_busy :
  assert property (@(posedge clk) disable iff (!rst_n)
      compiler_store_req.valid |-> compiler_adapt_busy)
  else $error("lbg_lut_compiler: store request while idle");

  done_ends_busy :
  assert property (@(posedge clk) disable iff (!rst_n)
      compiler_adapt_done |-> !compiler_adapt_busy && $past(
      compiler_adapt_busy
  ));

  error_with_done :
  assert property (@(posedge clk) disable iff (!rst_n)
      compiler_adapt_error |-> compiler_adapt_done);

  // One store request outstanding, answered once
  logic store_open_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      store_open_q <= 1'b0;
    end else if (compiler_store_req.valid) begin
      store_open_q <= 1'b1;
    end else if (store_compiler_rsp.valid) begin
      store_open_q <= 1'b0;
    end
  end

  store_one_outstanding :
  assert property (@(posedge clk) disable iff (!rst_n)
      compiler_store_req.valid |-> !store_open_q && !store_compiler_rsp.valid)
  else $error("lbg_lut_compiler: second store request before the answer");

  store_answer_expected :
  assert property (@(posedge clk) disable iff (!rst_n) store_compiler_rsp.valid |-> store_open_q);

  idle_nothing_open :
  assert property (@(posedge clk) disable iff (!rst_n)
      !compiler_adapt_busy && !compiler_store_req.valid |-> !store_open_q);

  // Reads and writes run through the entries in order
  int unsigned reads_q;
  int unsigned writes_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      reads_q  <= 0;
      writes_q <= 0;
    end else if (adapt_compiler_start && !compiler_adapt_busy) begin
      reads_q  <= 0;
      writes_q <= 0;
    end else if (compiler_store_req.valid) begin
      if (compiler_store_req.op == StoreOpRead) reads_q <= reads_q + 1;
      if (compiler_store_req.op == StoreOpWrite) writes_q <= writes_q + 1;
    end
  end

  store_ops :
  assert property (@(posedge clk) disable iff (!rst_n)
      compiler_store_req.valid |->
      (compiler_store_req.op == StoreOpRead) || (compiler_store_req.op == StoreOpWrite));

  read_order :
  assert property (@(posedge clk) disable iff (!rst_n)
      compiler_store_req.valid && (compiler_store_req.op == StoreOpRead) |->
      32'(compiler_store_req.entry) == reads_q)
  else $error("lbg_lut_compiler: read of entry %0d out of order", compiler_store_req.entry);

  write_order :
  assert property (@(posedge clk) disable iff (!rst_n)
      compiler_store_req.valid && (compiler_store_req.op == StoreOpWrite) |->
      (32'(compiler_store_req.entry) == writes_q) && (writes_q < reads_q))
  else $error("lbg_lut_compiler: write of entry %0d out of order", compiler_store_req.entry);

  // Every FMA result comes back with the tag of the oldest request in flight
  logic [FmaTagWidth-1:0] tag_fifo_q[$];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tag_fifo_q.delete();
    end else begin
      if (fma_compiler_rsp.valid && compiler_adapt_busy && (tag_fifo_q.size() != 0)) begin
        void'(tag_fifo_q.pop_front());
      end
      if (compiler_fma_req.valid) tag_fifo_q.push_back(compiler_fma_req.tag);
    end
  end

  result_in_order :
  assert property (@(posedge clk) disable iff (!rst_n)
      fma_compiler_rsp.valid && compiler_adapt_busy |->
      (tag_fifo_q.size() != 0) && (fma_compiler_rsp.tag == tag_fifo_q[0]))
  else $error("lbg_lut_compiler: FMA result with tag %0h out of order", fma_compiler_rsp.tag);

  // Results come FmaLatency clocks after their requests
  lbg_fma_req_t [FmaLatency-1:0] req_pipe_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      req_pipe_q <= '0;
    end else begin
      req_pipe_q <= {req_pipe_q[FmaLatency-2:0], compiler_fma_req};
    end
  end

  result_latency :
  assert property (@(posedge clk) disable iff (!rst_n)
      req_pipe_q[FmaLatency-1].valid |->
      fma_compiler_rsp.valid && (fma_compiler_rsp.tag == req_pipe_q[FmaLatency-1].tag));

  // A chain issues step s only after its step s-1 result has returned
  int unsigned returned_q[Chains];
  logic [ChainWidth-1:0] req_chain;
  logic [StepWidth-1:0] req_step;
  logic [ChainWidth-1:0] rsp_chain;
  logic [StepWidth-1:0] rsp_step;

  assign req_chain = compiler_fma_req.tag[ChainWidth-1:0];
  assign req_step  = compiler_fma_req.tag[ChainWidth+:StepWidth];
  assign rsp_chain = fma_compiler_rsp.tag[ChainWidth-1:0];
  assign rsp_step  = fma_compiler_rsp.tag[ChainWidth+:StepWidth];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int j = 0; j < Chains; j++) returned_q[j] <= NoStep;
    end else if (adapt_compiler_start && !compiler_adapt_busy) begin
      for (int j = 0; j < Chains; j++) returned_q[j] <= NoStep;
    end else if (fma_compiler_rsp.valid && compiler_adapt_busy) begin
      returned_q[rsp_chain] <= 32'(rsp_step);
    end
  end

  step_after_result :
  assert property (@(posedge clk) disable iff (!rst_n)
      compiler_fma_req.valid && (req_step != '0) |->
      returned_q[req_chain] == 32'(req_step) - 1)
  else
    $error("lbg_lut_compiler: chain %0d step %0d issued before its operand", req_chain, req_step);

  tag_fields :
  assert property (@(posedge clk) disable iff (!rst_n)
      compiler_fma_req.valid |-> !compiler_fma_req.tag[FmaTagWidth-1] && (req_step < NumOrders));

  // Steps 0 to 3 evaluate at no more than the hold entry h = min(k_max + 1, 63) of the start.
  // The ratios are positive binary32 values, so they order as unsigned integers.
  function automatic lbg_fp32_t hold_ratio(logic [LutIndexWidth-1:0] k);
    lbg_fp32_t value;
    value = '0;
    for (int p = 0; p < LutIndexWidth; p++) begin
      if (k[p]) value = {1'b0, 8'(127 - LutIndexWidth + p), 23'((32'(k) << (23 - p)) & 32'h7FFFFF)};
    end
    return value;
  endfunction

  logic [LutIndexWidth-1:0] hold_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hold_q <= '1;
    end else if (adapt_compiler_start && !compiler_adapt_busy) begin
      hold_q <= (&accum_compiler_k_max) ? accum_compiler_k_max : accum_compiler_k_max + 1'b1;
    end
  end

  ratio_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      compiler_fma_req.valid && (req_step < StepWidth'(NumOrders - 1)) |->
      compiler_fma_req.b <= hold_ratio(
      hold_q
  ))
  else $error("lbg_lut_compiler: r %h above the hold entry %0d", compiler_fma_req.b, hold_q);

  // Coefficients hold still while a compile runs
  for (genvar c = 0; c < NumBasis; c++) begin : g_coef
    lbg_cfp32_t coef_q;

    always_ff @(posedge clk) coef_q <= solver_compiler_coef[c];

    coef_stable :
    assert property (@(posedge clk) disable iff (!rst_n) compiler_adapt_busy && $past(
        compiler_adapt_busy
    ) |-> solver_compiler_coef[c] == coef_q)
    else $error("lbg_lut_compiler: coefficient %0d changed during a compile", c);
  end

endmodule
