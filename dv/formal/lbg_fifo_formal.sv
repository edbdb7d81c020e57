// Formal harness of lbg_fifo: one tracked entry, a shadow count and the show-ahead head
module lbg_fifo_formal #(
    parameter  int unsigned Depth      = 4,
    parameter  int unsigned Width      = 4,
    localparam int unsigned LevelWidth = $clog2(Depth + 1)
) (
    input logic             clk,
    input logic             rst_n,
    input logic             clear,
    input logic             push,
    input logic [Width-1:0] push_data,
    input logic             pop,
    input logic             track
);

  localparam logic [LevelWidth-1:0] FullLevel = LevelWidth'(Depth);
  // The head reaches pop_data on the third clock after its push
  localparam logic [1:0] FirstPopWait = 2'd3;

  logic                  full;
  logic                  empty;
  logic [     Width-1:0] pop_data;
  logic [LevelWidth-1:0] level;

  lbg_fifo #(
      .Depth(Depth),
      .Width(Width)
  ) u_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .clear    (clear),
      .push     (push),
      .push_data(push_data),
      .full     (full),
      .pop      (pop),
      .pop_data (pop_data),
      .empty    (empty),
      .level    (level)
  );

  logic                  push_accept;
  logic                  pop_accept;
  logic                  tracked_q;
  logic [     Width-1:0] tracked_data_q;
  logic [LevelWidth-1:0] tracked_ahead_q;
  logic [LevelWidth-1:0] count_q;
  logic [           1:0] wait_q;
  logic                  head_held_q;
  logic [     Width-1:0] head_data_q;

  // Producer and consumer are free, the FIFO ignores a push when full and a pop when empty
  assign push_accept = push && !full && !clear;
  assign pop_accept  = pop && !empty && !clear;

  // Tracked entry and the number of entries ahead of it
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tracked_q       <= 1'b0;
      tracked_data_q  <= '0;
      tracked_ahead_q <= '0;
    end else if (clear) begin
      tracked_q <= 1'b0;
    end else if (!tracked_q) begin
      if (push_accept && track) begin
        tracked_q       <= 1'b1;
        tracked_data_q  <= push_data;
        tracked_ahead_q <= level - LevelWidth'(pop_accept);
      end
    end else if (pop_accept) begin
      if (tracked_ahead_q == '0) begin
        tracked_q <= 1'b0;
      end else begin
        tracked_ahead_q <= tracked_ahead_q - 1'b1;
      end
    end
  end

  // Shadow count, clocks at a nonzero level with nothing shown, previous head
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      count_q     <= '0;
      wait_q      <= '0;
      head_held_q <= 1'b0;
      head_data_q <= '0;
    end else begin
      if (clear) begin
        count_q <= '0;
      end else begin
        count_q <= count_q + LevelWidth'(push_accept) - LevelWidth'(pop_accept);
      end
      if ((level != '0) && empty && !clear) begin
        wait_q <= (wait_q == FirstPopWait) ? wait_q : wait_q + 2'd1;
      end else begin
        wait_q <= '0;
      end
      head_held_q <= !empty && !pop && !clear;
      head_data_q <= pop_data;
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
      !(tracked_q && pop_accept && (tracked_ahead_q == '0) && (pop_data != tracked_data_q)));
  f_tracked_present :
  assert property (@(posedge clk) !rst_n || !(tracked_q && (tracked_ahead_q >= level)));
  f_level_counts :
  assert property (@(posedge clk) !rst_n || (level == count_q));
  f_level_in_range :
  assert property (@(posedge clk) !rst_n || (level <= FullLevel));
  f_full_at_depth :
  assert property (@(posedge clk) !rst_n || (full == (level == FullLevel)));
  f_empty_at_zero :
  assert property (@(posedge clk) !rst_n || !((level == '0) && !empty));
  f_head_shown :
  assert property (@(posedge clk) !rst_n || (wait_q != FirstPopWait));
  f_head_held :
  assert property (@(posedge clk) !rst_n || !(head_held_q && (empty || (pop_data != head_data_q))));

`else

  tracked_order :
  assert property (@(posedge clk) disable iff (!rst_n)
      tracked_q && pop_accept && (tracked_ahead_q == '0) |-> pop_data == tracked_data_q)
  else $error("lbg_fifo: tracked entry popped out of order or changed");

  tracked_present :
  assert property (@(posedge clk) disable iff (!rst_n) tracked_q |-> tracked_ahead_q < level)
  else $error("lbg_fifo: tracked entry lost");

  level_counts :
  assert property (@(posedge clk) disable iff (!rst_n) level == count_q)
  else $error("lbg_fifo: level %0d against %0d accepted", level, count_q);

  level_in_range :
  assert property (@(posedge clk) disable iff (!rst_n) level <= FullLevel)
  else $error("lbg_fifo: level above depth");

  full_at_depth :
  assert property (@(posedge clk) disable iff (!rst_n) full == (level == FullLevel))
  else $error("lbg_fifo: full disagrees with level");

  empty_at_zero :
  assert property (@(posedge clk) disable iff (!rst_n) level == '0 |-> empty)
  else $error("lbg_fifo: not empty at level 0");

  head_shown :
  assert property (@(posedge clk) disable iff (!rst_n)
      (level != '0) && empty && !clear ##1 (level != '0) && empty && !clear
      |=> !((level != '0) && empty && !clear))
  else $error("lbg_fifo: stored entry not shown within three clocks");

  head_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      !empty && !pop && !clear |=> !empty && $stable(
      pop_data
  ))
  else $error("lbg_fifo: head changed without a pop");

`endif

endmodule
