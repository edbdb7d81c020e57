// Known control outputs of lbg_top once reset has been released
module lbg_top_known_chk
  import lbg_pkg::*;
(
    input logic                                       clk,
    input logic                                       rst_n,
    input logic [   NumChains-1:0]                    s_axis_tx_tready,
    input logic [   NumChains-1:0]                    s_axis_beam_tready,
    input logic [   NumChains-1:0]                    m_axis_dac_tvalid,
    input logic [   NumChains-1:0][IqWidth*Lanes-1:0] m_axis_dac_tdata,
    input logic                                       s_axis_obs_tready,
    input logic [ApbAddrWidth-1:0]                    paddr,
    input logic                                       psel,
    input logic                                       penable,
    input logic                                       pwrite,
    input logic [ApbDataWidth-1:0]                    prdata,
    input logic                                       pready,
    input logic                                       pslverr,
    input logic                                       irq
);

  // Written with procedural checks only, so that Icarus can run it on the
  // netlist started from unknown values. The reset synchronizer releases on
  // the second edge, so the checks start on the third.
  localparam logic [1:0] SettleClocks = 2'd3;

  logic [1:0] settle_q;
  logic settled;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      settle_q <= '0;
    end else if (!settled) begin
      settle_q <= settle_q + 2'd1;
    end
  end

  assign settled = settle_q == SettleClocks;

  always @(posedge clk) begin
    if (rst_n === 1'b1 && settled === 1'b1) begin
      if ($isunknown(
              {
                s_axis_tx_tready,
                s_axis_beam_tready,
                m_axis_dac_tvalid,
                s_axis_obs_tready,
                pready,
                irq
              }
          ))
        $error(
            "unknown control output: tx_tready %b beam_tready %b dac_tvalid %b pready %b irq %b",
            s_axis_tx_tready,
            s_axis_beam_tready,
            m_axis_dac_tvalid,
            pready,
            irq
        );
      if (psel && penable && pready && $isunknown(pslverr)) $error("unknown pslverr");
      if (psel && penable && pready && !pwrite && !pslverr && $isunknown(prdata))
        $error("unknown prdata on read of %h", paddr);
      for (int c = 0; c < NumChains; c++) begin
        if (m_axis_dac_tvalid[c] && $isunknown(m_axis_dac_tdata[c]))
          $error("chain %0d: unknown m_axis_dac_tdata", c);
      end
    end
  end

endmodule
