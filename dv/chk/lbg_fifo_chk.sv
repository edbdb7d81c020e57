// Rules of lbg_fifo use and its counters
module lbg_fifo_chk #(
    parameter  int unsigned Depth      = 256,
    parameter  int unsigned Width      = 64,
    localparam int unsigned LevelWidth = $clog2(Depth + 1)
) (
    input logic                  clk,
    input logic                  rst_n,
    input logic                  clear,
    input logic                  push,
    input logic                  full,
    input logic                  pop,
    input logic [     Width-1:0] pop_data,
    input logic                  empty,
    input logic [LevelWidth-1:0] level
);

  localparam logic [LevelWidth-1:0] FullLevel = LevelWidth'(Depth);

  // Use
  push_when_full :
  assert property (@(posedge clk) disable iff (!rst_n) push |-> !full)
  else $error("lbg_fifo: push while full");

  pop_when_empty :
  assert property (@(posedge clk) disable iff (!rst_n) pop |-> !empty)
  else $error("lbg_fifo: pop while empty");

  controls_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown({clear, push, pop}))
  else $error("lbg_fifo: unknown clear, push or pop");

  // Counters and flags
  flags_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown({full, empty, level}))
  else $error("lbg_fifo: unknown full, empty or level");

  level_in_range :
  assert property (@(posedge clk) disable iff (!rst_n) level <= FullLevel)
  else $error("lbg_fifo: level %0d above depth", level);

  full_matches_level :
  assert property (@(posedge clk) disable iff (!rst_n) full == (level == FullLevel))
  else $error("lbg_fifo: full disagrees with level %0d", level);

  empty_when_no_level :
  assert property (@(posedge clk) disable iff (!rst_n) (level == '0) |-> empty)
  else $error("lbg_fifo: not empty at level 0");

  level_step :
  assert property (@(posedge clk) disable iff (!rst_n) !clear |=> level == $past(
      level
  ) + LevelWidth'($past(
      push
  )) - LevelWidth'($past(
      pop
  )))
  else $error("lbg_fifo: level did not follow push and pop");

  clear_empties :
  assert property (@(posedge clk) disable iff (!rst_n) clear |=> empty && level == '0)
  else $error("lbg_fifo: clear left entries");

  // Show-ahead head holds until popped
  head_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      !empty && !pop && !clear |=> !empty && $stable(
      pop_data
  ))
  else $error("lbg_fifo: head changed without a pop");

endmodule
