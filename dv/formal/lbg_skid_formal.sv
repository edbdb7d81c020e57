// Formal harness of lbg_skid: one tracked beat, a shadow count and the output handshake
module lbg_skid_formal #(
    parameter int unsigned Width = 4
) (
    input logic             clk,
    input logic             rst_n,
    input logic             clear,
    input logic             in_valid,
    input logic [Width-1:0] in_data,
    input logic             out_ready,
    input logic             track
);

  localparam int unsigned CountWidth = 2;
  localparam logic [CountWidth-1:0] Capacity = 2'd2;

  logic             in_ready;
  logic             out_valid;
  logic [Width-1:0] out_data;

  lbg_skid #(
      .Width(Width)
  ) u_skid (
      .clk      (clk),
      .rst_n    (rst_n),
      .clear    (clear),
      .in_valid (in_valid),
      .in_ready (in_ready),
      .in_data  (in_data),
      .out_valid(out_valid),
      .out_ready(out_ready),
      .out_data (out_data)
  );

  logic                  in_accept;
  logic                  out_accept;
  logic                  tracked_q;
  logic [     Width-1:0] tracked_data_q;
  logic [CountWidth-1:0] tracked_ahead_q;
  logic [CountWidth-1:0] count_q;
  logic                  out_held_q;
  logic [     Width-1:0] out_data_q;
  logic                  out_ready_q;

  // A clear drops the buffered beats, so it ends the count and the tracking
  assign in_accept  = in_valid && in_ready && !clear;
  assign out_accept = out_valid && out_ready && !clear;

  // Tracked beat and the number of beats ahead of it
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tracked_q       <= 1'b0;
      tracked_data_q  <= '0;
      tracked_ahead_q <= '0;
    end else if (clear) begin
      tracked_q <= 1'b0;
    end else if (!tracked_q) begin
      if (in_accept && track) begin
        tracked_q       <= 1'b1;
        tracked_data_q  <= in_data;
        tracked_ahead_q <= count_q - CountWidth'(out_accept);
      end
    end else if (out_accept) begin
      if (tracked_ahead_q == '0) begin
        tracked_q <= 1'b0;
      end else begin
        tracked_ahead_q <= tracked_ahead_q - 1'b1;
      end
    end
  end

  // Shadow count and previous output
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      count_q     <= '0;
      out_held_q  <= 1'b0;
      out_data_q  <= '0;
      out_ready_q <= 1'b0;
    end else begin
      if (clear) begin
        count_q <= '0;
      end else begin
        count_q <= count_q + CountWidth'(in_accept) - CountWidth'(out_accept);
      end
      out_held_q  <= out_valid && !out_ready && !clear;
      out_data_q  <= out_data;
      out_ready_q <= out_ready;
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

  f_tracked_order :
  assert property (@(posedge clk) !rst_n ||
      !(tracked_q && out_accept && (tracked_ahead_q == '0) && (out_data != tracked_data_q)));
  f_tracked_present :
  assert property (@(posedge clk) !rst_n || !(tracked_q && (tracked_ahead_q >= count_q)));
  f_count_in_range :
  assert property (@(posedge clk) !rst_n || (count_q <= Capacity));
  f_valid_counts :
  assert property (@(posedge clk) !rst_n || (out_valid == (count_q != '0)));
  f_ready_counts :
  assert property (@(posedge clk) !rst_n || (in_ready == (count_q != Capacity)));
  f_out_held :
  assert property (@(posedge clk) !rst_n ||
      !(out_held_q && (!out_valid || (out_data != out_data_q))));
  f_ready_after_drain :
  assert property (@(posedge clk) !rst_n || !(out_ready_q && !in_ready));

`else

  tracked_order :
  assert property (@(posedge clk) disable iff (!rst_n)
      tracked_q && out_accept && (tracked_ahead_q == '0) |-> out_data == tracked_data_q)
  else $error("lbg_skid: tracked beat left out of order or changed");

  tracked_present :
  assert property (@(posedge clk) disable iff (!rst_n) tracked_q |-> tracked_ahead_q < count_q)
  else $error("lbg_skid: tracked beat lost");

  count_in_range :
  assert property (@(posedge clk) disable iff (!rst_n) count_q <= Capacity)
  else $error("lbg_skid: more than two beats accepted");

  valid_counts :
  assert property (@(posedge clk) disable iff (!rst_n) out_valid == (count_q != '0))
  else $error("lbg_skid: out_valid disagrees with %0d beats held", count_q);

  ready_counts :
  assert property (@(posedge clk) disable iff (!rst_n) in_ready == (count_q != Capacity))
  else $error("lbg_skid: in_ready disagrees with %0d beats held", count_q);

  out_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      out_valid && !out_ready && !clear |=> out_valid && $stable(
      out_data
  ))
  else $error("lbg_skid: out_valid or out_data changed before out_ready");

  ready_after_drain :
  assert property (@(posedge clk) disable iff (!rst_n) out_ready |=> in_ready)
  else $error("lbg_skid: in_ready low after a clock of out_ready");

`endif

endmodule
