// Synthesized lbg_regs in Icarus from unknown state, under random APB and status traffic
`timescale 1ns / 1ps
module lbg_netlist_regs_tb;
  import lbg_pkg::*;

  localparam realtime ClockHalfPeriod = 1.017;
  localparam realtime Settle = ClockHalfPeriod / 2;
  localparam int unsigned ResetClocks = 8;
  localparam int unsigned IdleClocks = 64;
  localparam int unsigned ApbMaxWait = 64;
  localparam int unsigned ChainCfgWidth = NumChains * $bits(lbg_chain_cfg_t);
  localparam int unsigned ChainStatusWidth = NumChains * $bits(lbg_chain_status_t);
  localparam int unsigned ChainEventWidth = NumChains * $bits(lbg_chain_event_t);
  localparam int unsigned ChainReqWidth = NumChains * $bits(lbg_win_req_t);
  localparam int unsigned ChainRspWidth = NumChains * $bits(lbg_win_rsp_t);
  localparam int unsigned ReqWidth = $bits(lbg_win_req_t);
  localparam int unsigned RspWidth = $bits(lbg_win_rsp_t);
  localparam int unsigned CaptureEventWidth = $bits(lbg_capture_event_t);
  localparam int unsigned IrqWidth = lbg_reg_pkg::IrqLoopWidth;

  logic                         clk;
  logic                         rst_n;
  logic [     ApbAddrWidth-1:0] paddr;
  logic                         psel;
  logic                         penable;
  logic                         pwrite;
  logic [     ApbDataWidth-1:0] pwdata;
  logic [                  3:0] pstrb;
  logic [                  2:0] pprot;
  logic [     ApbDataWidth-1:0] prdata;
  logic                         pready;
  logic                         pslverr;
  logic                         irq;
  logic [    ChainCfgWidth-1:0] regs_chain_cfg;
  logic [        NumChains-1:0] regs_chain_enable;
  logic [ ChainStatusWidth-1:0] chain_regs_status;
  logic [  ChainEventWidth-1:0] chain_regs_event;
  logic [    ChainReqWidth-1:0] regs_chain_win_req;
  logic [    ChainRspWidth-1:0] chain_regs_win_rsp;
  logic [CaptureEventWidth-1:0] capture_regs_event;
  logic [         ReqWidth-1:0] regs_capture_win_req;
  logic [         RspWidth-1:0] capture_regs_win_rsp;
  logic [         ReqWidth-1:0] regs_adapt_win_req;
  logic [         RspWidth-1:0] adapt_regs_win_rsp;
  logic [         IrqWidth-1:0] adapt_regs_irq;

  lbg_regs u_dut (
      .clk                 (clk),
      .rst_n               (rst_n),
      .paddr               (paddr),
      .psel                (psel),
      .penable             (penable),
      .pwrite              (pwrite),
      .pwdata              (pwdata),
      .pstrb               (pstrb),
      .pprot               (pprot),
      .prdata              (prdata),
      .pready              (pready),
      .pslverr             (pslverr),
      .irq                 (irq),
      .regs_chain_cfg      (regs_chain_cfg),
      .regs_chain_enable   (regs_chain_enable),
      .chain_regs_status   (chain_regs_status),
      .chain_regs_event    (chain_regs_event),
      .regs_chain_win_req  (regs_chain_win_req),
      .chain_regs_win_rsp  (chain_regs_win_rsp),
      .capture_regs_event  (capture_regs_event),
      .regs_capture_win_req(regs_capture_win_req),
      .capture_regs_win_rsp(capture_regs_win_rsp),
      .regs_adapt_win_req  (regs_adapt_win_req),
      .adapt_regs_win_rsp  (adapt_regs_win_rsp),
      .adapt_regs_irq      (adapt_regs_irq)
  );

  initial clk = 1'b0;
  always #(ClockHalfPeriod) clk = ~clk;

  int unsigned       errors;
  int unsigned       clocks;
  int unsigned       seed;
  int unsigned       transfers;
  int                trace;
  logic              checking;

  // Icarus gives a wrong $isunknown of a concatenation, so it tests a vector
  logic        [2:0] control_outputs;
  assign control_outputs = {pready, pslverr, irq};

  // Every control output is checked on every falling edge from the end of reset on
  always @(negedge clk) begin
    if (checking && $isunknown(control_outputs)) begin
      errors++;
      if (errors <= 10) begin
        $display("FAIL clock %0d: pready %b pslverr %b irq %b", clocks, pready, pslverr, irq);
      end
    end
    if (trace != 0) begin
      $fdisplay(trace, "%0d %h %b %b %b %h %b %h %h %h", clocks, prdata, pready, pslverr, irq,
                regs_chain_cfg, regs_chain_enable, regs_chain_win_req, regs_capture_win_req,
                regs_adapt_win_req);
    end
    clocks++;
  end

  // Icarus advances a seed variable only through its argument
  function automatic int unsigned random_word();
    return $urandom(seed);
  endfunction

  // Status, events and window responses change at random on the falling edge
  task automatic drive_inputs();
    chain_regs_status = {random_word(), random_word(), random_word()};
    chain_regs_event = random_word() % 8 == 0 ? random_word() : '0;
    capture_regs_event = random_word() % 8 == 0 ? random_word() : '0;
    adapt_regs_irq = random_word() % 8 == 0 ? random_word() : '0;
    chain_regs_win_rsp = {random_word() % 4 == 0, random_word() % 16 == 0, random_word()};
    capture_regs_win_rsp = {random_word() % 4 == 0, random_word() % 16 == 0, random_word()};
    adapt_regs_win_rsp = {random_word() % 4 == 0, random_word() % 16 == 0, random_word()};
  endtask

  // Addresses near the bases of the map, and now and then anywhere. Half of them fall in the
  // first 16 words of a base, where the control and commit registers are.
  function automatic logic [ApbAddrWidth-1:0] pick_address();
    logic [ApbAddrWidth-1:0] bases[8] = '{
        lbg_reg_pkg::GlobalBase,
        lbg_reg_pkg::CaptureRegBase,
        lbg_reg_pkg::ChainBase,
        lbg_reg_pkg::ChainBase + lbg_reg_pkg::BeamWinOffset,
        lbg_reg_pkg::ChainBase + lbg_reg_pkg::PulseWinOffset,
        lbg_reg_pkg::SlotWinBase,
        lbg_reg_pkg::CaptureBufBase,
        ApbAddrWidth'(random_word())
    };
    int unsigned words = random_word() % 2 == 0 ? 16 : 80;
    return (bases[random_word()%8] + (random_word() % words) * 4) & ~ApbAddrWidth'(3);
  endfunction

  // APB transfer from a falling edge, ended after ApbMaxWait clocks without pready
  task automatic apb_transfer();
    int unsigned waited;
    paddr   = pick_address();
    pwrite  = random_word() % 2;
    pwdata  = random_word();
    pstrb   = random_word() % 4 == 0 ? 4'(random_word()) : 4'hf;
    pprot   = random_word() % 8 == 0 ? 3'(random_word()) : 3'b000;
    psel    = 1'b1;
    penable = 1'b0;
    @(negedge clk);
    drive_inputs();
    penable = 1'b1;
    waited  = 0;
    #(Settle);
    while (pready !== 1'b1 && waited < ApbMaxWait) begin
      @(negedge clk);
      drive_inputs();
      #(Settle);
      waited++;
    end
    @(negedge clk);
    drive_inputs();
    psel    = 1'b0;
    penable = 1'b0;
  endtask

  initial begin
    string trace_name;

    errors   = 0;
    clocks   = 0;
    checking = 1'b0;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("transfers=%d", transfers)) transfers = 200;
    trace = $value$plusargs("trace=%s", trace_name) ? $fopen(trace_name, "w") : 0;

    // Inputs idle and known, every flop unknown
    rst_n = 1'b1;
    paddr = '0;
    psel = 1'b0;
    penable = 1'b0;
    pwrite = 1'b0;
    pwdata = '0;
    pstrb = '0;
    pprot = '0;
    chain_regs_status = '0;
    chain_regs_event = '0;
    chain_regs_win_rsp = '0;
    capture_regs_event = '0;
    capture_regs_win_rsp = '0;
    adapt_regs_win_rsp = '0;
    adapt_regs_irq = '0;

    #(ClockHalfPeriod / 2);
    rst_n = 1'b0;
    repeat (ResetClocks) @(posedge clk);
    @(negedge clk);
    checking = 1'b1;
    rst_n = 1'b1;
    repeat (IdleClocks) @(negedge clk);

    repeat (transfers) begin
      apb_transfer();
      repeat (random_word() % 3) begin
        @(negedge clk);
        drive_inputs();
      end
    end
    repeat (4) @(negedge clk);

    if (trace != 0) $fclose(trace);
    if (errors == 0) begin
      $display("PASS pready, pslverr and irq known from reset on, %0d clocks, %0d transfers",
               clocks, transfers);
    end else begin
      $display("FAIL %0d clocks with an unknown control output", errors);
    end
    $finish;
  end

endmodule
