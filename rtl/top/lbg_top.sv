// Lubango-DPD top level
//
// We instantiate the register bank, one transmit chain per lane group, the shared capture
// engine and the adaptation engine. The chains never wait on the capture engine, the adaptation
// engine or the register bank, so a stalled DAC or observation stream only rejects captures.
module lbg_top
  import lbg_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input  logic [NumChains-1:0]              s_axis_tx_tvalid,
    output logic [NumChains-1:0]              s_axis_tx_tready,
    input  logic [NumChains-1:0][IqWidth-1:0] s_axis_tx_tdata,

    input  logic [NumChains-1:0]       s_axis_beam_tvalid,
    output logic [NumChains-1:0]       s_axis_beam_tready,
    input  logic [NumChains-1:0][63:0] s_axis_beam_tdata,

    output logic [NumChains-1:0]                    m_axis_dac_tvalid,
    input  logic [NumChains-1:0]                    m_axis_dac_tready,
    output logic [NumChains-1:0][IqWidth*Lanes-1:0] m_axis_dac_tdata,

    input  logic                     s_axis_obs_tvalid,
    output logic                     s_axis_obs_tready,
    input  logic [IqWidth*Lanes-1:0] s_axis_obs_tdata,
    input  logic [ ChainIdWidth-1:0] s_axis_obs_tid,
    input  logic [              2:0] s_axis_obs_tuser,

    input  logic [ApbAddrWidth-1:0] paddr,
    input  logic                    psel,
    input  logic                    penable,
    input  logic                    pwrite,
    input  logic [ApbDataWidth-1:0] pwdata,
    input  logic [             3:0] pstrb,
    input  logic [             2:0] pprot,
    output logic [ApbDataWidth-1:0] prdata,
    output logic                    pready,
    output logic                    pslverr,

    output logic irq
);

  logic                                                             sync_rst_n;

  lbg_chain_cfg_t                     [NumChains-1:0]               regs_chain_cfg;
  logic                               [NumChains-1:0]               regs_chain_enable;
  lbg_chain_status_t                  [NumChains-1:0]               chain_regs_status;
  lbg_chain_event_t                   [NumChains-1:0]               chain_regs_event;
  lbg_win_req_t                       [NumChains-1:0]               regs_chain_win_req;
  lbg_win_rsp_t                       [NumChains-1:0]               chain_regs_win_rsp;
  lbg_tap_t                           [NumChains-1:0]               chain_capture_tap;
  lbg_dac_tap_t                       [NumChains-1:0]               chain_capture_dac;
  lbg_cmd_exec_t                      [NumChains-1:0]               chain_capture_exec;
  lbg_store_rsp_t                     [NumChains-1:0]               store_adapt_rsp;
  logic                               [NumChains-1:0][        15:0] regs_capture_settle;
  logic                               [NumChains-1:0][        15:0] regs_capture_delay;

  lbg_capture_event_t                                               capture_regs_event;
  lbg_capture_pkg::lbg_capture_head_t                               capture_adapt_head;
  logic                                                             capture_adapt_rd_ready;
  lbg_capture_pkg::lbg_cap_rd_rsp_t                                 capture_adapt_rd_rsp;
  logic                                                             adapt_capture_head_ready;
  lbg_adapt_pkg::lbg_slot_mask_t                                    adapt_capture_release;
  lbg_adapt_pkg::lbg_slot_mask_t                                    adapt_capture_busy;
  lbg_adapt_pkg::lbg_beam_mask_t                                    adapt_capture_decline;
  lbg_capture_pkg::lbg_cap_rd_req_t                                 adapt_capture_rd_req;
  lbg_win_req_t                                                     regs_adapt_win_req;
  lbg_win_rsp_t                                                     adapt_regs_win_rsp;

  // Beam-store ports of the adaptation engine, and the window requests that reach the chains
  lbg_store_req_t                     [NumChains-1:0]               adapt_store_req;
  logic                               [NumChains-1:0][NumBeams-1:0] adapt_store_beam_busy;
  logic                               [NumChains-1:0]               adapt_store_job_idle;
  logic                               [NumChains-1:0]               adapt_chain_hold;
  lbg_win_req_t                       [NumChains-1:0]               chain_win_req;
  lbg_win_req_t                       [NumChains-1:0]               chain_win_held_q;
  lbg_adapt_ctrl_pkg::lbg_loop_irq_t                                adapt_regs_irq;
  lbg_win_req_t                                                     regs_capture_win_req;
  lbg_win_rsp_t                                                     capture_regs_win_rsp;

  // Reset synchronizer
  lbg_reset_sync u_reset_sync (
      .clk      (clk),
      .rst_n_in (rst_n),
      .rst_n_out(sync_rst_n)
  );

  // Register bank
  lbg_regs u_regs (
      .clk                 (clk),
      .rst_n               (sync_rst_n),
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

  // A disabled chain's window makes every slot writable, so we hold its window requests while
  // the adaptation engine still has work on that chain's store, and pass them on once it has
  // let go.
  for (genvar chain = 0; chain < NumChains; chain++) begin : g_hold
    always_ff @(posedge clk or negedge sync_rst_n) begin
      if (!sync_rst_n) begin
        chain_win_held_q[chain] <= '0;
      end else if (regs_chain_win_req[chain].valid && adapt_chain_hold[chain]) begin
        chain_win_held_q[chain] <= regs_chain_win_req[chain];
      end else if (!adapt_chain_hold[chain]) begin
        chain_win_held_q[chain].valid <= 1'b0;
      end
    end

    always_comb begin
      if (adapt_chain_hold[chain]) begin
        chain_win_req[chain] = '0;
      end else if (chain_win_held_q[chain].valid) begin
        chain_win_req[chain] = chain_win_held_q[chain];
      end else begin
        chain_win_req[chain] = regs_chain_win_req[chain];
      end
    end
  end

  // Transmit chains
  for (genvar chain = 0; chain < NumChains; chain++) begin : g_chain
    lbg_chain u_chain (
        .clk                  (clk),
        .rst_n                (sync_rst_n),
        .s_axis_tx_tvalid     (s_axis_tx_tvalid[chain]),
        .s_axis_tx_tready     (s_axis_tx_tready[chain]),
        .s_axis_tx_tdata      (s_axis_tx_tdata[chain]),
        .s_axis_beam_tvalid   (s_axis_beam_tvalid[chain]),
        .s_axis_beam_tready   (s_axis_beam_tready[chain]),
        .s_axis_beam_tdata    (s_axis_beam_tdata[chain]),
        .m_axis_dac_tvalid    (m_axis_dac_tvalid[chain]),
        .m_axis_dac_tready    (m_axis_dac_tready[chain]),
        .m_axis_dac_tdata     (m_axis_dac_tdata[chain]),
        .regs_chain_cfg       (regs_chain_cfg[chain]),
        .regs_chain_enable    (regs_chain_enable[chain]),
        .chain_regs_status    (chain_regs_status[chain]),
        .chain_regs_event     (chain_regs_event[chain]),
        .regs_chain_win_req   (chain_win_req[chain]),
        .chain_regs_win_rsp   (chain_regs_win_rsp[chain]),
        .chain_capture_tap    (chain_capture_tap[chain]),
        .chain_capture_dac    (chain_capture_dac[chain]),
        .chain_capture_exec   (chain_capture_exec[chain]),
        .adapt_store_req      (adapt_store_req[chain]),
        .store_adapt_rsp      (store_adapt_rsp[chain]),
        .adapt_store_beam_busy(adapt_store_beam_busy[chain]),
        .adapt_store_job_idle (adapt_store_job_idle[chain])
    );

    assign regs_capture_settle[chain] = regs_chain_cfg[chain].capture_settle;
    assign regs_capture_delay[chain]  = regs_chain_cfg[chain].capture_delay;
  end

  // Shared capture engine
  lbg_capture u_capture (
      .clk                      (clk),
      .rst_n                    (sync_rst_n),
      .chain_capture_tap        (chain_capture_tap),
      .chain_capture_dac        (chain_capture_dac),
      .chain_capture_exec       (chain_capture_exec),
      .regs_capture_chain_enable(regs_chain_enable),
      .regs_capture_settle      (regs_capture_settle),
      .regs_capture_delay       (regs_capture_delay),
      .s_axis_obs_tvalid        (s_axis_obs_tvalid),
      .s_axis_obs_tdata         (s_axis_obs_tdata),
      .s_axis_obs_tid           (s_axis_obs_tid),
      .s_axis_obs_tuser         (s_axis_obs_tuser),
      .regs_capture_win_req     (regs_capture_win_req),
      .capture_regs_win_rsp     (capture_regs_win_rsp),
      .capture_regs_event       (capture_regs_event),
      .capture_adapt_head       (capture_adapt_head),
      .adapt_capture_head_ready (adapt_capture_head_ready),
      .adapt_capture_release    (adapt_capture_release),
      .adapt_capture_busy       (adapt_capture_busy),
      .adapt_capture_decline    (adapt_capture_decline),
      .adapt_capture_rd_req     (adapt_capture_rd_req),
      .capture_adapt_rd_ready   (capture_adapt_rd_ready),
      .capture_adapt_rd_rsp     (capture_adapt_rd_rsp)
  );

  // Adaptation engine
  lbg_adapt u_adapt (
      .clk                     (clk),
      .rst_n                   (sync_rst_n),
      .capture_adapt_head      (capture_adapt_head),
      .adapt_capture_head_ready(adapt_capture_head_ready),
      .adapt_capture_busy      (adapt_capture_busy),
      .adapt_capture_release   (adapt_capture_release),
      .adapt_capture_decline   (adapt_capture_decline),
      .adapt_capture_rd_req    (adapt_capture_rd_req),
      .capture_adapt_rd_ready  (capture_adapt_rd_ready),
      .capture_adapt_rd_rsp    (capture_adapt_rd_rsp),
      .regs_adapt_win_req      (regs_adapt_win_req),
      .adapt_regs_win_rsp      (adapt_regs_win_rsp),
      .regs_adapt_chain_cfg    (regs_chain_cfg),
      .regs_adapt_chain_enable (regs_chain_enable),
      .adapt_regs_irq          (adapt_regs_irq),
      .adapt_store_req         (adapt_store_req),
      .store_adapt_rsp         (store_adapt_rsp),
      .adapt_store_beam_busy   (adapt_store_beam_busy),
      .adapt_store_job_idle    (adapt_store_job_idle),
      .regs_store_win_req      (chain_win_req),
      .store_regs_win_rsp      (chain_regs_win_rsp),
      .adapt_chain_hold        (adapt_chain_hold)
  );

  // The observation ADC cannot be stalled
  assign s_axis_obs_tready = 1'b1;

endmodule
