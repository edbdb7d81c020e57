// Credit admission and output queue of one transmit chain
//
// The credit count starts at the FIFO depth, drops by the number of output beats an input beat
// will produce when that beat is accepted, and rises by one for every beat taken on the DAC
// port, so the FIFO and the output register together never hold more than Depth beats. The FIFO
// feeds m_axis_dac through a two-entry register, so tready reaches no RAM enable. A disable
// resets the credits and drops every queued beat.
module lbg_chain_credit
  import lbg_pkg::*;
#(
    parameter int unsigned Depth         = OutFifoDepth,
    parameter int unsigned Width         = IqWidth * Lanes,
    parameter int unsigned BeatsPerInput = OutBeatsPerInput
) (
    input logic clk,
    input logic rst_n,

    input logic chain_credit_enable,

    input  logic s_axis_tx_tvalid,
    output logic s_axis_tx_tready,

    input logic             blank_fifo_valid,
    input logic [Width-1:0] blank_fifo_data,

    output logic             m_axis_dac_tvalid,
    input  logic             m_axis_dac_tready,
    output logic [Width-1:0] m_axis_dac_tdata
);

  localparam int unsigned CreditWidth = $clog2(Depth + 1);
  localparam int unsigned LevelWidth = $clog2(Depth + 1);
  localparam logic [CreditWidth-1:0] CreditsFull = CreditWidth'(Depth);
  localparam logic [CreditWidth-1:0] CreditsPerInput = CreditWidth'(BeatsPerInput);
  // Two output beats per input beat take two datapath clocks
  localparam bit AcceptEveryOther = BeatsPerInput > 1;

  logic                   credit_clear;
  logic                   in_accept;
  logic                   in_accept_q;
  logic [CreditWidth-1:0] credit_count_q;
  logic                   credit_ok;
  logic                   dac_handshake;

  logic                   fifo_full;
  logic                   fifo_empty;
  logic                   fifo_pop;
  logic [      Width-1:0] fifo_pop_data;
  logic [ LevelWidth-1:0] fifo_level;
  logic                   unused_fifo_status;
  logic                   skid_in_ready;
  logic                   out_reg_valid;

  assign credit_clear = !chain_credit_enable;

  // Admission
  assign credit_ok = credit_count_q >= CreditsPerInput;
  assign s_axis_tx_tready = chain_credit_enable && credit_ok && !(AcceptEveryOther && in_accept_q);
  assign in_accept = s_axis_tx_tvalid && s_axis_tx_tready;
  assign dac_handshake = m_axis_dac_tvalid && m_axis_dac_tready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      credit_count_q <= CreditsFull;
      in_accept_q    <= 1'b0;
    end else if (credit_clear) begin
      credit_count_q <= CreditsFull;
      in_accept_q    <= 1'b0;
    end else begin
      credit_count_q <= credit_count_q + CreditWidth'(dac_handshake)
                        - (in_accept ? CreditsPerInput : '0);
      in_accept_q <= in_accept;
    end
  end

  // Output FIFO
  lbg_fifo #(
      .Depth(Depth),
      .Width(Width)
  ) u_out_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .clear    (credit_clear),
      .push     (blank_fifo_valid),
      .push_data(blank_fifo_data),
      .full     (fifo_full),
      .pop      (fifo_pop),
      .pop_data (fifo_pop_data),
      .empty    (fifo_empty),
      .level    (fifo_level)
  );

  assign unused_fifo_status = ^{fifo_full, fifo_level};

  // Output register
  assign fifo_pop = !fifo_empty && skid_in_ready;
  assign m_axis_dac_tvalid = out_reg_valid && !credit_clear;

  lbg_skid #(
      .Width(Width)
  ) u_out_reg (
      .clk      (clk),
      .rst_n    (rst_n),
      .clear    (credit_clear),
      .in_valid (!fifo_empty),
      .in_ready (skid_in_ready),
      .in_data  (fifo_pop_data),
      .out_valid(out_reg_valid),
      .out_ready(m_axis_dac_tready),
      .out_data (m_axis_dac_tdata)
  );

endmodule
