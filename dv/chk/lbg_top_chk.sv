// Stream, APB and known-value rules at the pins of lbg_top
module lbg_top_chk
  import lbg_pkg::*;
#(
    parameter int unsigned WinMaxLatency = 256
) (
    input logic                                       clk,
    // The assertions read rst_n in disable iff, which lint counts as a
    // synchronous use of an asynchronous reset
    /* verilator lint_off SYNCASYNCNET */
    input logic                                       rst_n,
    /* verilator lint_on SYNCASYNCNET */
    input logic [   NumChains-1:0]                    s_axis_tx_tvalid,
    input logic [   NumChains-1:0]                    s_axis_tx_tready,
    input logic [   NumChains-1:0]                    s_axis_beam_tready,
    input logic [   NumChains-1:0]                    m_axis_dac_tvalid,
    input logic [   NumChains-1:0]                    m_axis_dac_tready,
    input logic [   NumChains-1:0][IqWidth*Lanes-1:0] m_axis_dac_tdata,
    input logic                                       s_axis_obs_tready,
    input logic [ApbAddrWidth-1:0]                    paddr,
    input logic                                       psel,
    input logic                                       penable,
    input logic                                       pwrite,
    // Only the chain enable bits are decoded
    /* verilator lint_off UNUSEDSIGNAL */
    input logic [ApbDataWidth-1:0]                    pwdata,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic [             3:0]                    pstrb,
    input logic [ApbDataWidth-1:0]                    prdata,
    input logic                                       pready,
    input logic                                       pslverr,
    input logic                                       irq
);

  localparam logic [ApbAddrWidth-1:0] ChainEnableAddr = 20'h00010;
  // Registers ignore the byte address bits
  localparam int unsigned ByteAddrWidth = $clog2(ApbDataWidth / 8);
  localparam logic [ApbAddrWidth-1:0] CaptureRegBase = 20'h00400;
  localparam logic [ApbAddrWidth-1:0] CaptureRegEnd = 20'h00800;
  localparam logic [ApbAddrWidth-1:0] CaptureBufBase = 20'h80000;
  localparam logic [ApbAddrWidth-1:0] CaptureBufEnd = 20'hC0000;
  localparam logic [ApbAddrWidth-1:0] AdaptWinBase = 20'h08000;
  localparam logic [ApbAddrWidth-1:0] AdaptWinEnd = 20'h0C000;
  localparam logic [ApbAddrWidth-1:0] ChainWinBase = 20'h01400;
  localparam logic [ApbAddrWidth-1:0] ChainWinEnd = 20'h02000;
  localparam logic [ApbAddrWidth-1:0] SlotWinBase = 20'h40000;
  localparam int unsigned ChainStride = 'h1000;
  localparam int unsigned SlotStride = 'h10000;
  // Clocks after the reset release before the outputs must be known (the
  // synchronizer releases on the second edge) and after a disable before
  // the chain must look idle
  localparam int unsigned SettleClocks = 3;
  localparam int unsigned DisableGrace = 4;
  localparam int unsigned GraceWidth = $clog2(DisableGrace + 1);
  localparam int unsigned CountWidth = 16;
  // A window access answered WinMaxLatency clocks after its request waits one clock more
  localparam int unsigned ApbMaxWait = WinMaxLatency + 1;
  localparam int signed CreditLimit = OutFifoDepth;

  logic apb_write_done;
  logic enable_addr;
  logic enable_write;
  logic apb_window;
  logic [NumChains-1:0] chain_enable_q;
  logic [1:0] settle_q;
  logic settled;
  logic [CountWidth-1:0] apb_wait_q;

  // Enable seen on the APB. The design may act on the write anywhere in its
  // access phase, so the idle check pauses for the whole transfer.
  assign apb_write_done = psel && penable && pready && pwrite && !pslverr;
  assign enable_addr = paddr[ApbAddrWidth-1:ByteAddrWidth]
      == ChainEnableAddr[ApbAddrWidth-1:ByteAddrWidth];
  assign enable_write = psel && pwrite && enable_addr;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      chain_enable_q <= '0;
    end else if (apb_write_done && enable_addr && pstrb[0]) begin
      chain_enable_q <= pwdata[NumChains-1:0];
    end
  end

  // Reset settling
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      settle_q <= '0;
    end else if (!settled) begin
      settle_q <= settle_q + 2'd1;
    end
  end

  assign settled = settle_q == 2'(SettleClocks);

  // APB completion bound
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      apb_wait_q <= '0;
    end else if (psel && penable && !pready) begin
      apb_wait_q <= apb_wait_q + 1'b1;
    end else begin
      apb_wait_q <= '0;
    end
  end

  a_apb_bound :
  assert property (@(posedge clk) disable iff (!rst_n) apb_wait_q <= CountWidth'(ApbMaxWait))
  else $error("APB access at %h waits more than %0d clocks", paddr, ApbMaxWait);

  // Everything but a forwarded window access completes after one wait state
  always_comb begin
    apb_window = 1'b0;
    if ((paddr >= CaptureRegBase && paddr < CaptureRegEnd)
        || (paddr >= CaptureBufBase && paddr < CaptureBufEnd)
        || (paddr >= AdaptWinBase && paddr < AdaptWinEnd))
      apb_window = 1'b1;
    for (int c = 0; c < NumChains; c++) begin
      if ((paddr >= ChainWinBase + ApbAddrWidth'(c * ChainStride)
           && paddr < ChainWinEnd + ApbAddrWidth'(c * ChainStride))
          || (paddr >= SlotWinBase + ApbAddrWidth'(c * SlotStride)
           && paddr < SlotWinBase + ApbAddrWidth'((c + 1) * SlotStride)))
        apb_window = 1'b1;
    end
    if (pwrite && pstrb != 4'hF) apb_window = 1'b0;
  end

  a_apb_register_wait :
  assert property (@(posedge clk) disable iff (!rst_n)
      psel && penable && !apb_window |-> pready == (apb_wait_q == 1))
  else
    $error(
        "APB access at %h: pready %b after %0d wait states, expected exactly one",
        paddr,
        pready,
        apb_wait_q
    );

  a_apb_idle_outputs :
  assert property (@(posedge clk) disable iff (!rst_n)
      !(psel && penable && pready) |-> !pslverr && prdata == '0)
  else $error("pslverr %b prdata %h outside a completing cycle", pslverr, prdata);

  a_apb_write_rdata :
  assert property (@(posedge clk) disable iff (!rst_n)
      psel && penable && pready && pwrite |-> prdata == '0)
  else $error("prdata %h on a write to %h", prdata, paddr);

  // Known values, also run on the netlist
  lbg_top_known_chk u_known_chk (
      .clk               (clk),
      .rst_n             (rst_n),
      .s_axis_tx_tready  (s_axis_tx_tready),
      .s_axis_beam_tready(s_axis_beam_tready),
      .m_axis_dac_tvalid (m_axis_dac_tvalid),
      .m_axis_dac_tdata  (m_axis_dac_tdata),
      .s_axis_obs_tready (s_axis_obs_tready),
      .paddr             (paddr),
      .psel              (psel),
      .penable           (penable),
      .pwrite            (pwrite),
      .prdata            (prdata),
      .pready            (pready),
      .pslverr           (pslverr),
      .irq               (irq)
  );

  a_obs_ready :
  assert property (@(posedge clk) disable iff (!rst_n) settled |-> s_axis_obs_tready)
  else $error("s_axis_obs_tready low");

  for (genvar c = 0; c < NumChains; c++) begin : g_chain
    logic [GraceWidth-1:0] disabled_q;
    logic tx_fire;
    logic dac_fire;
    int signed credit_q;
    int signed credit_d;

    assign tx_fire  = s_axis_tx_tvalid[c] && s_axis_tx_tready[c];
    assign dac_fire = m_axis_dac_tvalid[c] && m_axis_dac_tready[c];

    // Disabled long enough to be idle
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        disabled_q <= '0;
      end else if (chain_enable_q[c] || enable_write) begin
        disabled_q <= '0;
      end else if (disabled_q != GraceWidth'(DisableGrace)) begin
        disabled_q <= disabled_q + 1'b1;
      end
    end

    // Beats admitted and not yet delivered
    always_comb begin
      credit_d = credit_q;
      if (tx_fire) credit_d = credit_d + int'(OutBeatsPerInput);
      if (dac_fire) credit_d = credit_d - 1;
      if (credit_d < 0) credit_d = 0;
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        credit_q <= 0;
      end else if (!chain_enable_q[c]) begin
        credit_q <= 0;
      end else begin
        credit_q <= credit_d;
      end
    end

    // DAC stream holds a stalled beat
    a_dac_hold :
    assert property (@(posedge clk) disable iff (!rst_n)
        m_axis_dac_tvalid[c] && !m_axis_dac_tready[c] && chain_enable_q[c]
        |=> m_axis_dac_tvalid[c] || !chain_enable_q[c])
    else $error("chain %0d: m_axis_dac_tvalid dropped without tready", c);

    a_dac_stable :
    assert property (@(posedge clk) disable iff (!rst_n)
        m_axis_dac_tvalid[c] && !m_axis_dac_tready[c] && chain_enable_q[c]
        |=> $stable(
        m_axis_dac_tdata[c]
    ) || !chain_enable_q[c])
    else $error("chain %0d: m_axis_dac_tdata changed under a stalled beat", c);

    // Disabled chain is idle
    a_disabled_idle :
    assert property (@(posedge clk) disable iff (!rst_n)
        disabled_q == GraceWidth'(DisableGrace)
        |-> !s_axis_tx_tready[c] && !s_axis_beam_tready[c] && !m_axis_dac_tvalid[c])
    else
      $error(
          "chain %0d: disabled but tx_tready %b beam_tready %b dac_tvalid %b",
          c,
          s_axis_tx_tready[c],
          s_axis_beam_tready[c],
          m_axis_dac_tvalid[c]
      );

    // Admission by credit
    a_credit :
    assert property (@(posedge clk) disable iff (!rst_n) credit_q <= CreditLimit)
    else $error("chain %0d: %0d beats admitted beyond the output FIFO", c, credit_q);

    // One input beat every other clock in the small build
    if (SmallBuild) begin : g_interval
      a_tx_interval :
      assert property (@(posedge clk) disable iff (!rst_n) tx_fire |=> !tx_fire)
      else $error("chain %0d: s_axis_tx accepted on consecutive clocks", c);
    end
  end

endmodule
