// Capture engine: window bus, execution record timing, allocation, completion queue, readout
module lbg_capture_chk
  import lbg_pkg::*;
  import lbg_capture_pkg::*;
#(
    parameter int unsigned MaxClocks = 128
) (
    input logic                                  clk,
    input logic                                  rst_n,
    input lbg_tap_t           [   NumChains-1:0] chain_capture_tap,
    input lbg_cmd_exec_t      [   NumChains-1:0] chain_capture_exec,
    input logic               [   NumChains-1:0] regs_capture_chain_enable,
    input lbg_win_req_t                          regs_capture_win_req,
    input lbg_win_rsp_t                          capture_regs_win_rsp,
    input lbg_capture_head_t                     capture_adapt_head,
    input lbg_capture_state_e [CaptureSlots-1:0] slot_state,
    input logic               [CaptureSlots-1:0] slot_free,
    input logic               [CaptureSlots-1:0] alloc,
    input logic               [CaptureSlots-1:0] alloc_q,
    input logic               [CaptureSlots-1:0] slot_read,
    input logic               [CaptureSlots-1:0] queued_q
);

  // Record at most this many clocks after the tap beat of its start, and this far apart
  localparam int unsigned ExecLag = 3;
  localparam int unsigned ExecSpacing = 4;
  localparam int unsigned CountWidth = $clog2(MaxClocks + 1);

  logic active_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      active_q <= 1'b0;
    end else begin
      active_q <= 1'b1;
    end
  end

  // Window bus
  logic                  outstanding_q;
  logic [CountWidth-1:0] clocks_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      outstanding_q <= 1'b0;
      clocks_q <= '0;
    end else if (regs_capture_win_req.valid) begin
      outstanding_q <= 1'b1;
      clocks_q <= '0;
    end else if (capture_regs_win_rsp.valid) begin
      outstanding_q <= 1'b0;
    end else if (outstanding_q && clocks_q != CountWidth'(MaxClocks)) begin
      clocks_q <= clocks_q + 1'b1;
    end
  end

  window_one_outstanding :
  assert property (@(posedge clk) disable iff (!rst_n || !active_q)
      regs_capture_win_req.valid |-> !outstanding_q);

  window_response_expected :
  assert property (@(posedge clk) disable iff (!rst_n || !active_q)
      capture_regs_win_rsp.valid |-> outstanding_q);

  window_response_bounded :
  assert property (@(posedge clk) disable iff (!rst_n || !active_q)
      clocks_q != CountWidth'(MaxClocks));

  // Execution records against the tap history of their chain
  for (genvar c = 0; c < NumChains; c++) begin : g_chain

    logic            [                ExecLag:0] tap_valid_q;
    lbg_sample_num_t                             tap_number_q [ExecLag+1];
    logic                                        seen_q;
    lbg_sample_num_t                             seen_next_q;
    logic            [$clog2(ExecSpacing+1)-1:0] since_exec_q;
    lbg_sample_num_t                             next_sample;
    logic                                        seen;
    lbg_sample_num_t                             lead;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        tap_valid_q <= '0;
        seen_q <= 1'b0;
        since_exec_q <= '1;
      end else begin
        tap_valid_q <= {tap_valid_q[ExecLag-1:0], chain_capture_tap[c].valid};
        if (!regs_capture_chain_enable[c]) begin
          seen_q <= 1'b0;
        end else if (tap_valid_q[ExecLag]) begin
          seen_q <= 1'b1;
        end
        if (chain_capture_exec[c].valid) begin
          since_exec_q <= '0;
        end else if (since_exec_q != '1) begin
          since_exec_q <= since_exec_q + 1'b1;
        end
      end
    end

    always_ff @(posedge clk) begin
      tap_number_q[0] <= chain_capture_tap[c].number;
      for (int k = 1; k <= ExecLag; k++) begin
        tap_number_q[k] <= tap_number_q[k-1];
      end
      if (tap_valid_q[ExecLag]) begin
        seen_next_q <= tap_number_q[ExecLag] + SampleNumWidth'(Lanes);
      end
    end

    // Start minus the first sample not presented up to ExecLag + 1 clocks ago
    assign seen = seen_q || tap_valid_q[ExecLag];
    assign next_sample = tap_valid_q[ExecLag] ?
        tap_number_q[ExecLag] + SampleNumWidth'(Lanes) : seen_next_q;
    assign lead = chain_capture_exec[c].start - next_sample;

    exec_before_start :
    assert property (@(posedge clk) disable iff (!rst_n || !active_q)
        chain_capture_exec[c].valid && seen |-> !lead[SampleNumWidth-1])
    else
      $error("lbg_capture: record of chain %0d came over %0d clocks after its start", c, ExecLag);

    exec_spacing :
    assert property (@(posedge clk) disable iff (!rst_n || !active_q)
        chain_capture_exec[c].valid |-> since_exec_q >= ($bits(
        since_exec_q
    ))'(ExecSpacing - 1));

  end

  // Allocation, readout and queue
  for (genvar s = 0; s < CaptureSlots; s++) begin : g_slot

    alloc_free_slot :
    assert property (@(posedge clk) disable iff (!rst_n || !active_q) alloc[s] |-> slot_free[s]);

    // The slot is loaded one clock after the allocation, always from IDLE
    alloc_loads_idle :
    assert property (@(posedge clk) disable iff (!rst_n || !active_q)
        alloc[s] |=> alloc_q[s] && slot_state[s] == CapIdle ##1 slot_state[s] == CapArmed);

    read_not_written :
    assert property (@(posedge clk) disable iff (!rst_n || !active_q)
        slot_read[s] |-> !alloc_q[s] && (slot_state[s] == CapIdle || slot_state[s] == CapComplete));

    queued_complete :
    assert property (@(posedge clk) disable iff (!rst_n || !active_q)
        queued_q[s] |-> slot_state[s] == CapComplete);

  end

  head_queued :
  assert property (@(posedge clk) disable iff (!rst_n || !active_q)
      capture_adapt_head.valid |-> queued_q[capture_adapt_head.slot]);

  head_valid :
  assert property (@(posedge clk) disable iff (!rst_n || !active_q)
      (queued_q != '0) |-> capture_adapt_head.valid);

endmodule

bind lbg_capture lbg_capture_chk u_capture_chk (
    .clk                      (clk),
    .rst_n                    (rst_n),
    .chain_capture_tap        (chain_capture_tap),
    .chain_capture_exec       (chain_capture_exec),
    .regs_capture_chain_enable(regs_capture_chain_enable),
    .regs_capture_win_req     (regs_capture_win_req),
    .capture_regs_win_rsp     (capture_regs_win_rsp),
    .capture_adapt_head       (capture_adapt_head),
    .slot_state               (slot_state),
    .slot_free                (slot_free),
    .alloc                    (alloc),
    .alloc_q                  (alloc_q),
    .slot_read                (slot_read),
    .queued_q                 (queued_q)
);
