// Switcher invariants as one-expression assertions for SymbiYosys, with their helper state
module lbg_beam_formal
  import lbg_pkg::*;
#(
    parameter int unsigned EntryCount      = LutEntries,
    parameter int unsigned QueueDepth      = CmdQueueDepth,
    parameter int unsigned QueueLevelWidth = 4
) (
    input  logic                                 clk,
    input  logic                                 rst_n,
    input  logic                                 disabled,
    input  logic                                 s_axis_beam_tready,
    input  logic           [QueueLevelWidth-1:0] queue_level_q,
    input  logic                                 queue_push,
    input  logic                                 queue_pop,
    input  logic                                 cfr_act_valid,
    input  lbg_beat_sel_t                        switcher_act_sel,
    input  lbg_lut_write_t                       switcher_act_lut_write,
    input  logic                                 switcher_store_preload_start,
    input  logic                                 pending_armed,
    output logic                                 write_hits_read,
    output logic                                 read_unfilled,
    output logic                                 preload_done,
    output logic           [                6:0] preload_age_q
);

  // Preload start (D+1) to the first clock a switch may be decided (D+50) and to the write of
  // the last entry (D+70), for 64 entries. A short preload is armed as soon as a TX-off command.
  localparam int unsigned ArmAfterWrite = EntryCount + 9;
  localparam int unsigned ArmFloor = 2;
  localparam logic [6:0] ArmAge = 7'((ArmAfterWrite > ActLutReadDelay + ArmFloor) ?
      ArmAfterWrite - ActLutReadDelay : ArmFloor);
  localparam logic [6:0] DoneAge = 7'(EntryCount + 5);
  localparam int unsigned ReadAfterSel = ActLutReadDelay - SwitchLead;
  localparam logic [LutIndexWidth-1:0] LastEntry = LutIndexWidth'(EntryCount - 1);

  logic [ActLutReadDelay-1:0] beat_valid_pipe_q;
  lbg_beat_sel_t [ReadAfterSel-1:0] sel_pipe_q;
  logic read_valid;
  lbg_beat_sel_t read_sel;
  logic [1:0] half_filled_q;

  // Beats at the actuator, their selects and their working-LUT read
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      beat_valid_pipe_q <= '0;
      sel_pipe_q <= '0;
    end else begin
      // The chain discards the beats in flight when it is disabled, so their reads are not checked
      if (disabled) begin
        beat_valid_pipe_q <= '0;
      end else begin
        beat_valid_pipe_q <= {beat_valid_pipe_q[ActLutReadDelay-2:0], cfr_act_valid};
      end
      sel_pipe_q <= {sel_pipe_q[ReadAfterSel-2:0], switcher_act_sel};
    end
  end

  assign read_valid = beat_valid_pipe_q[ActLutReadDelay-1];
  assign read_sel = sel_pipe_q[ReadAfterSel-1];
  assign preload_done = switcher_act_lut_write.valid && (switcher_act_lut_write.entry == LastEntry);

  // A half is filled from the write of its entry 63 until the next write into it. Disable
  // leaves the flags alone, because beats decided before it are still read afterwards.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      half_filled_q <= '0;
    end else if (switcher_act_lut_write.valid) begin
      half_filled_q[switcher_act_lut_write.half] <= preload_done;
    end
  end

  // Clocks since the preload start, while the chain stays enabled
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      preload_age_q <= '0;
    end else if (disabled) begin
      preload_age_q <= '0;
    end else if (switcher_store_preload_start) begin
      preload_age_q <= 7'd1;
    end else if ((preload_age_q != '0) && (preload_age_q != DoneAge)) begin
      preload_age_q <= preload_age_q + 7'd1;
    end else begin
      preload_age_q <= '0;
    end
  end

  always_comb begin
    write_hits_read = 1'b0;
    read_unfilled   = 1'b0;
    for (int l = 0; l < Lanes; l++) begin
      if (read_valid && switcher_act_lut_write.valid &&
          (switcher_act_lut_write.half == read_sel[l].half)) begin
        write_hits_read = 1'b1;
      end
      if (read_valid && !read_sel[l].blank && !half_filled_q[read_sel[l].half]) begin
        read_unfilled = 1'b1;
      end
    end
  end

  f_queue_bound :
  assert property (@(posedge clk) !rst_n || (queue_level_q <= QueueLevelWidth'(QueueDepth)));
  f_ready_low_when_full :
  assert property (@(posedge clk) !rst_n ||
      !((queue_level_q == QueueLevelWidth'(QueueDepth)) && s_axis_beam_tready));
  f_ready_low_when_disabled :
  assert property (@(posedge clk) !rst_n || !(disabled && s_axis_beam_tready));
  f_push_only_ready :
  assert property (@(posedge clk) !rst_n || !(queue_push && !s_axis_beam_tready));
  f_no_pop_when_empty :
  assert property (@(posedge clk) !rst_n || !((queue_level_q == '0) && queue_pop));
  f_write_never_hits_read :
  assert property (@(posedge clk) !rst_n || !write_hits_read);
  f_read_filled_half :
  assert property (@(posedge clk) !rst_n || !read_unfilled);
  f_armed_in_time :
  assert property (@(posedge clk) !rst_n || !((preload_age_q == ArmAge) && !pending_armed));
  f_written_in_time :
  assert property (@(posedge clk) !rst_n || !((preload_age_q == DoneAge) && !preload_done));

endmodule
