// AXI4-Stream handshake rules of one stream, where a flush may abandon a waiting beat
module lbg_axis_chk #(
    parameter int unsigned Width = 32
) (
    input logic             clk,
    input logic             rst_n,
    input logic             flush,
    input logic             tvalid,
    input logic             tready,
    input logic [Width-1:0] tdata
);

  valid_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(tvalid))
  else $error("axis: unknown tvalid");

  ready_known :
  assert property (@(posedge clk) disable iff (!rst_n) tvalid |-> !$isunknown(tready))
  else $error("axis: unknown tready while tvalid");

  valid_held :
  assert property (@(posedge clk) disable iff (!rst_n) tvalid && !tready |=> tvalid || flush)
  else $error("axis: tvalid dropped before tready");

  data_held :
  assert property (@(posedge clk) disable iff (!rst_n) tvalid && !tready |=> $stable(tdata) || flush)
  else $error("axis: tdata changed before tready");

endmodule
