// Formal harness of the chain's credit gate and output queue, with a free-running datapath
//
// We keep the real lbg_chain_credit and replace everything between its input handshake and the
// FIFO push by an in-order datapath of any latency. Each accepted input beat owes BeatsPerInput
// pushes, and the datapath makes an owed push whenever datapath_push is high, with free data, so
// the chain's fixed latency is one of the cases covered. As in the chain, the enable request
// reaches the credit gate through a flop, a beat accepted as the request drops never enters,
// and a disable drops every beat in flight.
module lbg_chain_stream_formal #(
    parameter int unsigned Depth         = 4,
    parameter int unsigned Width         = 4,
    parameter int unsigned BeatsPerInput = 1
) (
    input logic             clk,
    input logic             rst_n,
    input logic             regs_chain_enable,
    input logic             s_axis_tx_tvalid,
    input logic             datapath_push,
    input logic [Width-1:0] datapath_data,
    input logic             m_axis_dac_tready,
    input logic             track
);

  localparam int unsigned OwedWidth = $clog2(2 * Depth + 2 * BeatsPerInput + 1);
  localparam logic [OwedWidth-1:0] OwedPerInput = OwedWidth'(BeatsPerInput);

  logic                 chain_enable_q;
  logic                 s_axis_tx_tready;
  logic                 in_accept;
  logic                 datapath_enter;
  logic [OwedWidth-1:0] datapath_owed_q;
  logic                 blank_fifo_valid;
  logic                 m_axis_dac_tvalid;
  logic [    Width-1:0] m_axis_dac_tdata;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      chain_enable_q <= 1'b0;
    end else begin
      chain_enable_q <= regs_chain_enable;
    end
  end

  lbg_chain_credit #(
      .Depth        (Depth),
      .Width        (Width),
      .BeatsPerInput(BeatsPerInput)
  ) u_credit (
      .clk                (clk),
      .rst_n              (rst_n),
      .chain_credit_enable(chain_enable_q),
      .s_axis_tx_tvalid   (s_axis_tx_tvalid),
      .s_axis_tx_tready   (s_axis_tx_tready),
      .blank_fifo_valid   (blank_fifo_valid),
      .blank_fifo_data    (datapath_data),
      .m_axis_dac_tvalid  (m_axis_dac_tvalid),
      .m_axis_dac_tready  (m_axis_dac_tready),
      .m_axis_dac_tdata   (m_axis_dac_tdata)
  );

  // Datapath, pushes owed by the accepted beats
  assign in_accept = s_axis_tx_tvalid && s_axis_tx_tready;
  assign datapath_enter = in_accept && regs_chain_enable;
  assign blank_fifo_valid = datapath_push && (datapath_owed_q != '0);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      datapath_owed_q <= '0;
    end else if (!chain_enable_q) begin
      datapath_owed_q <= '0;
    end else begin
      datapath_owed_q <= datapath_owed_q + (datapath_enter ? OwedPerInput : '0)
                         - OwedWidth'(blank_fifo_valid);
    end
  end

`ifdef FORMAL

  // Reset at the first clock
  logic started_q = 1'b0;
  always_ff @(posedge clk) started_q <= 1'b1;
  always_comb begin
    if (!started_q) begin
      assume (!rst_n);
    end
  end

`endif

endmodule

// The chain's stream checker as in simulation, without the fixed-latency checks
bind lbg_chain_credit lbg_chain_stream_chk #(
    .Depth        (Depth),
    .Width        (Width),
    .BeatsPerInput(BeatsPerInput),
    .FixedLatency (1'b0)
) u_stream_chk (
    .clk                (clk),
    .rst_n              (rst_n),
    .chain_credit_enable(chain_credit_enable),
    .s_axis_tx_tvalid   (s_axis_tx_tvalid),
    .s_axis_tx_tready   (s_axis_tx_tready),
    .blank_fifo_valid   (blank_fifo_valid),
    .blank_fifo_data    (blank_fifo_data),
    .m_axis_dac_tvalid  (m_axis_dac_tvalid),
    .m_axis_dac_tready  (m_axis_dac_tready),
    .m_axis_dac_tdata   (m_axis_dac_tdata),
    .credit_count       (credit_count_q),
    .fifo_level         (fifo_level),
    .out_reg_valid      (out_reg_valid),
    .out_reg_spare      (!skid_in_ready),
    .track              (lbg_chain_stream_formal.track)
);
