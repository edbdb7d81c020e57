// Capture engine: window bus, execution record timing, allocation, completion queue, readout
// and the adaptation read port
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
    input logic               [CaptureSlots-1:0] queued_q,
    input lbg_cap_rd_req_t                       adapt_capture_rd_req,
    input logic                                  capture_adapt_rd_ready,
    input lbg_cap_rd_rsp_t                       capture_adapt_rd_rsp
);

  // A record comes at least this many clocks before the tap beat of its start, because a slot
  // armed by it compares the tap from then on, and records come this far apart
  localparam int unsigned ExecLead = 3;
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

  // Execution records against the tap history of their chain. The record's start is kept for
  // ExecLead clocks and must not have been presented by the tap before then.
  for (genvar c = 0; c < NumChains; c++) begin : g_chain

    logic            [             ExecLead-1:0] exec_valid_q;
    lbg_sample_num_t                             exec_start_q [ExecLead];
    logic                                        seen_q;
    lbg_sample_num_t                             seen_next_q;
    logic            [$clog2(ExecSpacing+1)-1:0] since_exec_q;
    lbg_sample_num_t                             lead;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        exec_valid_q <= '0;
        seen_q <= 1'b0;
        since_exec_q <= '1;
      end else begin
        exec_valid_q <= {exec_valid_q[ExecLead-2:0], chain_capture_exec[c].valid};
        if (!regs_capture_chain_enable[c]) begin
          exec_valid_q <= '0;
          seen_q <= 1'b0;
        end else if (chain_capture_tap[c].valid) begin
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
      exec_start_q[0] <= chain_capture_exec[c].start;
      for (int k = 1; k < ExecLead; k++) begin
        exec_start_q[k] <= exec_start_q[k-1];
      end
      if (chain_capture_tap[c].valid) begin
        seen_next_q <= chain_capture_tap[c].number + SampleNumWidth'(Lanes);
      end
    end

    // Start minus the first sample that the tap had not presented before this clock
    assign lead = exec_start_q[ExecLead-1] - seen_next_q;

    exec_before_start :
    assert property (@(posedge clk) disable iff (!rst_n || !active_q)
        exec_valid_q[ExecLead-1] && seen_q |-> !lead[SampleNumWidth-1])
    else
      $error(
          "lbg_capture: record of chain %0d came under %0d clocks before its start", c, ExecLead
      );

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

  // Read port: the window wins a clock, and every taken request is answered after
  // CapReadLatency clocks exactly
  logic [CapReadLatency-1:0] rd_taken_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rd_taken_q <= '0;
    end else begin
      rd_taken_q <= {
        rd_taken_q[CapReadLatency-2:0], adapt_capture_rd_req.valid && capture_adapt_rd_ready
      };
    end
  end

  read_ready_window :
  assert property (@(posedge clk) disable iff (!rst_n || !active_q)
      capture_adapt_rd_ready == (slot_read == '0));

  read_answer_timed :
  assert property (@(posedge clk) disable iff (!rst_n || !active_q)
      capture_adapt_rd_rsp.valid == rd_taken_q[CapReadLatency-1]);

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
    .slot_read                (u_regs.slot_read),
    .queued_q                 (queued_q),
    .adapt_capture_rd_req     (adapt_capture_rd_req),
    .capture_adapt_rd_ready   (capture_adapt_rd_ready),
    .capture_adapt_rd_rsp     (capture_adapt_rd_rsp)
);
