// Top-level pins of lbg_top as seen by the testbench classes
interface lbg_tb_if (
    // Sampled by the classes only
    /* verilator lint_off UNUSEDSIGNAL */
    input logic clk
    /* verilator lint_on UNUSEDSIGNAL */
);
  import lbg_pkg::*;

  localparam int unsigned DacWidth = IqWidth * Lanes;

  // The classes drive and sample these pins through a virtual interface,
  // which lint does not follow
  /* verilator lint_off UNDRIVEN */
  /* verilator lint_off UNUSEDSIGNAL */

  logic rst_n;

  logic [NumChains-1:0] s_axis_tx_tvalid;
  logic [NumChains-1:0] s_axis_tx_tready;
  logic [NumChains-1:0][IqWidth-1:0] s_axis_tx_tdata;

  logic [NumChains-1:0] s_axis_beam_tvalid;
  logic [NumChains-1:0] s_axis_beam_tready;
  logic [NumChains-1:0][$bits(lbg_beam_cmd_t)-1:0] s_axis_beam_tdata;

  logic [NumChains-1:0] m_axis_dac_tvalid;
  logic [NumChains-1:0] m_axis_dac_tready;
  logic [NumChains-1:0][DacWidth-1:0] m_axis_dac_tdata;

  logic s_axis_obs_tvalid;
  logic s_axis_obs_tready;
  logic [DacWidth-1:0] s_axis_obs_tdata;
  logic [ChainIdWidth-1:0] s_axis_obs_tid;
  logic [$bits(lbg_obs_user_t)-1:0] s_axis_obs_tuser;

  logic [ApbAddrWidth-1:0] paddr;
  logic psel;
  logic penable;
  logic pwrite;
  logic [ApbDataWidth-1:0] pwdata;
  logic [ApbDataWidth/8-1:0] pstrb;
  logic [2:0] pprot;
  logic [ApbDataWidth-1:0] prdata;
  logic pready;
  logic pslverr;

  logic irq;
  /* verilator lint_on UNUSEDSIGNAL */
  /* verilator lint_on UNDRIVEN */

endinterface
