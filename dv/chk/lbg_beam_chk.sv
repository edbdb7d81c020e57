// Switcher invariants: queue, preload timing and per-lane set selection
module lbg_beam_chk
  import lbg_pkg::*;
#(
    parameter int unsigned EntryCount      = LutEntries,
    parameter int unsigned QueueDepth      = CmdQueueDepth,
    parameter int unsigned QueueLevelWidth = 4
) (
    input logic                                 clk,
    input logic                                 rst_n,
    input logic                                 disabled,
    input logic                                 s_axis_beam_tvalid,
    input logic                                 s_axis_beam_tready,
    input logic           [QueueLevelWidth-1:0] queue_level_q,
    input logic                                 queue_push,
    input logic                                 queue_pop,
    input logic                                 cfr_act_valid,
    input lbg_beat_sel_t                        switcher_act_sel,
    input lbg_lut_write_t                       switcher_act_lut_write,
    input logic                                 switcher_store_preload_start,
    input logic                                 pending_armed
);

  localparam int unsigned PreloadWriteClocks = EntryCount + 5;

  logic write_hits_read;
  logic read_unfilled;
  logic preload_done;
  logic [6:0] preload_age;

  // One-expression forms of the same invariants, with the helper state the forms below share
  lbg_beam_formal #(
      .EntryCount     (EntryCount),
      .QueueDepth     (QueueDepth),
      .QueueLevelWidth(QueueLevelWidth)
  ) u_formal (
      .clk                         (clk),
      .rst_n                       (rst_n),
      .disabled                    (disabled),
      .s_axis_beam_tready          (s_axis_beam_tready),
      .queue_level_q               (queue_level_q),
      .queue_push                  (queue_push),
      .queue_pop                   (queue_pop),
      .cfr_act_valid               (cfr_act_valid),
      .switcher_act_sel            (switcher_act_sel),
      .switcher_act_lut_write      (switcher_act_lut_write),
      .switcher_store_preload_start(switcher_store_preload_start),
      .pending_armed               (pending_armed),
      .write_hits_read             (write_hits_read),
      .read_unfilled               (read_unfilled),
      .preload_done                (preload_done),
      .preload_age_q               (preload_age)
  );

  // Queue
  a_queue_bound :
  assert property (@(posedge clk) disable iff (!rst_n) queue_level_q <= QueueDepth);
  a_ready_low_when_full :
  assert property (@(posedge clk) disable iff (!rst_n)
      (queue_level_q == QueueDepth) |-> !s_axis_beam_tready);
  a_no_push_when_full :
  assert property (@(posedge clk) disable iff (!rst_n)
      (queue_level_q == QueueDepth) && !queue_pop && !disabled |=>
      (queue_level_q == QueueDepth));
  a_ready_low_when_disabled :
  assert property (@(posedge clk) disable iff (!rst_n) disabled |-> !s_axis_beam_tready);
  a_no_pop_when_empty :
  assert property (@(posedge clk) disable iff (!rst_n) (queue_level_q == '0) |-> !queue_pop);
  a_push_only_ready :
  assert property (@(posedge clk) disable iff (!rst_n) queue_push |-> s_axis_beam_tready);

  // Preload progress
  a_no_preload_disabled :
  assert property (@(posedge clk) disable iff (!rst_n) disabled |=> !switcher_store_preload_start);
  a_preload_write_bound :
  assert property (@(posedge clk) disable iff (!rst_n)
      switcher_store_preload_start |-> ##[1:PreloadWriteClocks] (preload_done || disabled));
  a_preload_arm_bound :
  assert property (@(posedge clk) disable iff (!rst_n)
      (preload_age == u_formal.ArmAge - 7'd1) && !disabled |=> pending_armed);

  // Set selection
  a_sel_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(switcher_act_sel));
  a_write_never_hits_read :
  assert property (@(posedge clk) disable iff (!rst_n) !write_hits_read);
  a_read_filled_half :
  assert property (@(posedge clk) disable iff (!rst_n) !read_unfilled);

endmodule
