// Reset of the synthesized lbg_top from unknown state, in Icarus with the PDK cell models
`timescale 1ns / 1ps
module lbg_netlist_x_tb;
  import lbg_pkg::*;

  localparam realtime ClockHalfPeriod = 1.017;
  localparam int unsigned ResetClocks = 8;
  localparam int unsigned IdleClocks = 64;
  localparam int unsigned ApbMaxWait = 129;

  logic                                               clk;
  logic                                               rst_n;
  logic        [    NumChains-1:0]                    s_axis_tx_tvalid;
  logic        [    NumChains-1:0]                    s_axis_tx_tready;
  logic        [    NumChains-1:0][      IqWidth-1:0] s_axis_tx_tdata;
  logic        [    NumChains-1:0]                    s_axis_beam_tvalid;
  logic        [    NumChains-1:0]                    s_axis_beam_tready;
  logic        [    NumChains-1:0][             63:0] s_axis_beam_tdata;
  logic        [    NumChains-1:0]                    m_axis_dac_tvalid;
  logic        [    NumChains-1:0]                    m_axis_dac_tready;
  logic        [    NumChains-1:0][IqWidth*Lanes-1:0] m_axis_dac_tdata;
  logic                                               s_axis_obs_tvalid;
  logic                                               s_axis_obs_tready;
  logic        [IqWidth*Lanes-1:0]                    s_axis_obs_tdata;
  logic        [ ChainIdWidth-1:0]                    s_axis_obs_tid;
  logic        [              2:0]                    s_axis_obs_tuser;
  logic        [ ApbAddrWidth-1:0]                    paddr;
  logic                                               psel;
  logic                                               penable;
  logic                                               pwrite;
  logic        [ ApbDataWidth-1:0]                    pwdata;
  logic        [              3:0]                    pstrb;
  logic        [              2:0]                    pprot;
  logic        [ ApbDataWidth-1:0]                    prdata;
  logic                                               pready;
  logic                                               pslverr;
  logic                                               irq;

  int unsigned                                        errors;

  lbg_top u_dut (
      .clk               (clk),
      .rst_n             (rst_n),
      .s_axis_tx_tvalid  (s_axis_tx_tvalid),
      .s_axis_tx_tready  (s_axis_tx_tready),
      .s_axis_tx_tdata   (s_axis_tx_tdata),
      .s_axis_beam_tvalid(s_axis_beam_tvalid),
      .s_axis_beam_tready(s_axis_beam_tready),
      .s_axis_beam_tdata (s_axis_beam_tdata),
      .m_axis_dac_tvalid (m_axis_dac_tvalid),
      .m_axis_dac_tready (m_axis_dac_tready),
      .m_axis_dac_tdata  (m_axis_dac_tdata),
      .s_axis_obs_tvalid (s_axis_obs_tvalid),
      .s_axis_obs_tready (s_axis_obs_tready),
      .s_axis_obs_tdata  (s_axis_obs_tdata),
      .s_axis_obs_tid    (s_axis_obs_tid),
      .s_axis_obs_tuser  (s_axis_obs_tuser),
      .paddr             (paddr),
      .psel              (psel),
      .penable           (penable),
      .pwrite            (pwrite),
      .pwdata            (pwdata),
      .pstrb             (pstrb),
      .pprot             (pprot),
      .prdata            (prdata),
      .pready            (pready),
      .pslverr           (pslverr),
      .irq               (irq)
  );

  initial clk = 1'b0;
  always #(ClockHalfPeriod) clk = ~clk;

  // Every control output, one bit each
  logic [3*NumChains+3:0] control_outputs;
  assign control_outputs = {
    s_axis_tx_tready, s_axis_beam_tready, m_axis_dac_tvalid, s_axis_obs_tready, pready, pslverr, irq
  };

  task automatic check_known(input string when);
    if ($isunknown(control_outputs)) begin
      errors++;
      if (errors <= 10) begin
        $display("FAIL %s: unknown control output, tx_tready %b beam_tready %b dac_tvalid %b",
                 when, s_axis_tx_tready, s_axis_beam_tready, m_axis_dac_tvalid,
                 " obs_tready %b pready %b pslverr %b irq %b", s_axis_obs_tready, pready, pslverr,
                 irq);
      end
    end
  endtask

  initial begin
    int unsigned wait_clocks;

    errors = 0;

    // Inputs idle and known, every flop and macro output unknown
    rst_n = 1'b1;
    s_axis_tx_tvalid = '0;
    s_axis_tx_tdata = '0;
    s_axis_beam_tvalid = '0;
    s_axis_beam_tdata = '0;
    m_axis_dac_tready = '1;
    s_axis_obs_tvalid = 1'b0;
    s_axis_obs_tdata = '0;
    s_axis_obs_tid = '0;
    s_axis_obs_tuser = '0;
    paddr = '0;
    psel = 1'b0;
    penable = 1'b0;
    pwrite = 1'b0;
    pwdata = '0;
    pstrb = '0;
    pprot = '0;

    // Reset asserted between clock edges, released on a falling edge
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

    // One APB read of the first register. The inputs change on the falling edge, so pready seen
    // there is what the next rising edge samples.
    paddr = '0;
    psel  = 1'b1;
    @(negedge clk);
    check_known("APB setup");
    penable = 1'b1;
    wait_clocks = 0;
    #(ClockHalfPeriod / 4);
    while (pready !== 1'b1 && wait_clocks < ApbMaxWait) begin
      check_known("APB access");
      @(negedge clk);
      #(ClockHalfPeriod / 4);
      wait_clocks++;
    end
    if (pready !== 1'b1) begin
      errors++;
      $display("FAIL APB read: no pready within %0d clocks", ApbMaxWait);
    end
    @(negedge clk);
    psel = 1'b0;
    penable = 1'b0;
    repeat (4) begin
      @(negedge clk);
      check_known("after APB read");
    end

    if (errors == 0) begin
      $display("PASS every control output known from reset on, %0d clocks", IdleClocks + 4);
    end else begin
      $display("FAIL %0d checks with an unknown control output", errors);
    end
    $finish;
  end

endmodule
