// Pulse window of one chain: one access outstanding, one response each, no write while enabled
module lbg_cfr_win_chk
  import lbg_pkg::*;
#(
    parameter int unsigned MaxClocks = 40
) (
    input logic                 clk,
    input logic                 rst_n,
    input logic                 req_valid,
    input logic                 rsp_valid,
    input logic [CfrStages-1:0] enable,
    input logic                 quiet,
    input logic                 pulse_write_en
);

  // Checks start on the first clock after reset, since flops may start from any value
  logic active_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      active_q <= 1'b0;
    end else begin
      active_q <= 1'b1;
    end
  end

  localparam int unsigned CountWidth = $clog2(MaxClocks + 1);

  logic                  outstanding_q;
  logic [CountWidth-1:0] clocks_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      outstanding_q <= 1'b0;
      clocks_q <= '0;
    end else if (req_valid) begin
      outstanding_q <= 1'b1;
      clocks_q <= '0;
    end else if (rsp_valid) begin
      outstanding_q <= 1'b0;
    end else if (outstanding_q && clocks_q != CountWidth'(MaxClocks)) begin
      clocks_q <= clocks_q + 1'b1;
    end
  end

  request_one_outstanding :
  assert property (@(posedge clk) disable iff (!rst_n || !active_q) req_valid |-> !outstanding_q);

  response_expected :
  assert property (@(posedge clk) disable iff (!rst_n || !active_q) rsp_valid |-> outstanding_q);

  response_bounded :
  assert property (@(posedge clk) disable iff (!rst_n || !active_q) clocks_q != CountWidth'(MaxClocks));

  write_disabled :
  assert property (@(posedge clk) disable iff (!rst_n || !active_q) pulse_write_en |-> (enable == '0) && quiet);

endmodule
