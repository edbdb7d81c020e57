// Reset of the synthesized lbg_chain from unknown state, in Icarus
`timescale 1ns / 1ps
module lbg_netlist_chain_tb;
  import lbg_pkg::*;

  localparam realtime ClockHalfPeriod = 1.017;
  localparam int unsigned ResetClocks = 8;
  localparam int unsigned IdleClocks = 64;

  logic                                 clk;
  logic                                 rst_n;
  logic                                 s_axis_tx_tvalid;
  logic                                 s_axis_tx_tready;
  logic [                  IqWidth-1:0] s_axis_tx_tdata;
  logic                                 s_axis_beam_tvalid;
  logic                                 s_axis_beam_tready;
  logic [                         63:0] s_axis_beam_tdata;
  logic                                 m_axis_dac_tvalid;
  logic                                 m_axis_dac_tready;
  logic [            IqWidth*Lanes-1:0] m_axis_dac_tdata;
  logic [   $bits(lbg_chain_cfg_t)-1:0] regs_chain_cfg;
  logic                                 regs_chain_enable;
  logic [$bits(lbg_chain_status_t)-1:0] chain_regs_status;
  logic [ $bits(lbg_chain_event_t)-1:0] chain_regs_event;
  logic [     $bits(lbg_win_req_t)-1:0] regs_chain_win_req;
  logic [     $bits(lbg_win_rsp_t)-1:0] chain_regs_win_rsp;
  logic [         $bits(lbg_tap_t)-1:0] chain_capture_tap;
  logic [     $bits(lbg_dac_tap_t)-1:0] chain_capture_dac;
  logic [    $bits(lbg_cmd_exec_t)-1:0] chain_capture_exec;
  logic [   $bits(lbg_store_req_t)-1:0] adapt_store_req;
  logic [   $bits(lbg_store_rsp_t)-1:0] store_adapt_rsp;
  logic [                 NumBeams-1:0] adapt_store_beam_busy;
  logic                                 adapt_store_job_idle;

  lbg_chain u_dut (
      .clk                  (clk),
      .rst_n                (rst_n),
      .s_axis_tx_tvalid     (s_axis_tx_tvalid),
      .s_axis_tx_tready     (s_axis_tx_tready),
      .s_axis_tx_tdata      (s_axis_tx_tdata),
      .s_axis_beam_tvalid   (s_axis_beam_tvalid),
      .s_axis_beam_tready   (s_axis_beam_tready),
      .s_axis_beam_tdata    (s_axis_beam_tdata),
      .m_axis_dac_tvalid    (m_axis_dac_tvalid),
      .m_axis_dac_tready    (m_axis_dac_tready),
      .m_axis_dac_tdata     (m_axis_dac_tdata),
      .regs_chain_cfg       (regs_chain_cfg),
      .regs_chain_enable    (regs_chain_enable),
      .chain_regs_status    (chain_regs_status),
      .chain_regs_event     (chain_regs_event),
      .regs_chain_win_req   (regs_chain_win_req),
      .chain_regs_win_rsp   (chain_regs_win_rsp),
      .chain_capture_tap    (chain_capture_tap),
      .chain_capture_dac    (chain_capture_dac),
      .chain_capture_exec   (chain_capture_exec),
      .adapt_store_req      (adapt_store_req),
      .store_adapt_rsp      (store_adapt_rsp),
      .adapt_store_beam_busy(adapt_store_beam_busy),
      .adapt_store_job_idle (adapt_store_job_idle)
  );

  initial clk = 1'b0;
  always #(ClockHalfPeriod) clk = ~clk;

  // The chain's stream handshakes, as a vector because Icarus gives a wrong $isunknown of a
  // concatenation
  logic [2:0] control_outputs;
  assign control_outputs = {s_axis_tx_tready, s_axis_beam_tready, m_axis_dac_tvalid};

  int unsigned errors;

  task automatic check_known(input string when);
    if ($isunknown(control_outputs)) begin
      errors++;
      if (errors <= 10) begin
        $display("FAIL %s: tx_tready %b beam_tready %b dac_tvalid %b", when, s_axis_tx_tready,
                 s_axis_beam_tready, m_axis_dac_tvalid);
      end
    end
  endtask

  initial begin
    errors = 0;

    // Inputs idle and known, every flop and macro output unknown
    rst_n = 1'b1;
    s_axis_tx_tvalid = 1'b0;
    s_axis_tx_tdata = '0;
    s_axis_beam_tvalid = 1'b0;
    s_axis_beam_tdata = '0;
    m_axis_dac_tready = 1'b1;
    regs_chain_cfg = '0;
    regs_chain_enable = 1'b0;
    regs_chain_win_req = '0;
    adapt_store_req = '0;
    adapt_store_beam_busy = '0;
    adapt_store_job_idle = 1'b1;

    #(ClockHalfPeriod / 2);
    rst_n = 1'b0;
    repeat (ResetClocks) @(posedge clk);
    @(negedge clk);
    check_known("in reset");
    rst_n = 1'b1;
    repeat (IdleClocks) begin
      @(negedge clk);
      check_known("after reset");
    end

    if (errors == 0) begin
      $display("PASS every stream handshake known from reset on, %0d clocks", IdleClocks);
    end else begin
      $display("FAIL %0d checks with an unknown handshake", errors);
    end
    $finish;
  end

endmodule
