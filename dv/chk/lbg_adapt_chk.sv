// Adaptation engine: capture queue and busy, read port, reader passes and beats, alignment and
// quality handshakes, accumulator stream and register window
module lbg_adapt_chk
  import lbg_pkg::*;
  import lbg_capture_pkg::*;
  import lbg_adapt_pkg::*;
#(
    parameter int unsigned WinMaxClocks = 4
) (
    input logic                                                 clk,
    input logic                                                 rst_n,
    input lbg_capture_head_t                                    capture_adapt_head,
    input logic                                                 adapt_capture_head_ready,
    input logic              [  CaptureSlots-1:0]               adapt_capture_busy,
    input logic              [  CaptureSlots-1:0]               adapt_capture_release,
    input logic              [     NumChains-1:0][NumBeams-1:0] adapt_capture_decline,
    input lbg_cap_rd_req_t                                      adapt_capture_rd_req,
    input logic                                                 capture_adapt_rd_ready,
    input lbg_cap_rd_rsp_t                                      capture_adapt_rd_rsp,
    input lbg_win_req_t                                         regs_adapt_win_req,
    input lbg_win_rsp_t                                         adapt_regs_win_rsp,
    input lbg_pass_req_t                                        adapt_reader_req,
    input logic                                                 reader_adapt_req_ready,
    input lbg_pass_beat_t                                       reader_adapt_beat,
    input logic                                                 adapt_reader_beat_ready,
    input lbg_pass_req_t                                        align_reader_req,
    input logic                                                 reader_align_req_ready,
    input logic                                                 align_start,
    input logic              [ProcCountWidth-1:0]               align_count,
    input logic                                                 align_apply,
    input logic                                                 align_adapt_done,
    input logic                                                 align_adapt_edge,
    input logic                                                 align_adapt_busy,
    input lbg_pass_beat_t                                       align_model_beat,
    input logic                                                 model_align_beat_ready,
    input lbg_ml_beat_t                                         model_quality_beat,
    input logic                                                 quality_adapt_done,
    input lbg_xe_beat_t                                         model_accum_beat,
    input logic                                                 accum_ready,
    input logic                                                 hist_owner,
    input logic                                                 measuring,
    input logic                                                 loop_enable,
    input logic              [  CaptureSlots-1:0]               ctrl_busy,
    input logic                                                 aligning,
    input logic                                                 applying
);

  localparam int unsigned WinCountWidth = $clog2(WinMaxClocks + 1);
  localparam int unsigned HistCountWidth = $clog2(HistSamples + 1);

  logic active_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      active_q <= 1'b0;
    end else begin
      active_q <= 1'b1;
    end
  end

  // Capture queue and busy
  controls_known :
  assert property (@(posedge clk) disable iff (!rst_n || !active_q) !$isunknown(
      {
        adapt_capture_head_ready,
        adapt_capture_busy,
        adapt_capture_rd_req.valid,
        reader_adapt_beat.valid,
        align_start,
        align_apply,
        adapt_regs_win_rsp.valid
      }
  ))
  else $error("lbg_adapt: unknown control output");

  head_taken_valid :
  assert property (@(posedge clk) disable iff (!rst_n || !active_q)
      adapt_capture_head_ready |-> capture_adapt_head.valid)
  else $error("lbg_adapt: head taken while not valid");

  busy_one_slot :
  assert property (@(posedge clk) disable iff (!rst_n || !active_q) $onehot0(adapt_capture_busy))
  else $error("lbg_adapt: more than one slot busy");

  for (genvar s = 0; s < CaptureSlots; s++) begin : g_slot

    busy_after_take :
    assert property (@(posedge clk) disable iff (!rst_n || !active_q)
        !adapt_capture_busy[s] ##1 adapt_capture_busy[s] |->
        $past(
        adapt_capture_head_ready && capture_adapt_head.slot == CaptureSlotWidth'(s)
    ))
    else $error("lbg_adapt: slot %0d busy without a take", s);

    busy_while_measuring :
    assert property (@(posedge clk) disable iff (!rst_n || !active_q)
        adapt_capture_busy[s] |-> measuring || ctrl_busy[s])
    else $error("lbg_adapt: slot %0d busy while the engine is idle", s);

    release_busy_slot :
    assert property (@(posedge clk) disable iff (!rst_n || !active_q)
        adapt_capture_release[s] |-> ctrl_busy[s])
    else $error("lbg_adapt: release of slot %0d that no job holds", s);

  end

  take_when_idle :
  assert property (@(posedge clk) disable iff (!rst_n || !active_q)
      adapt_capture_head_ready |-> !measuring && adapt_capture_busy == '0)
  else $error("lbg_adapt: head taken during a measurement");

  // With the loop disabled the engine declines nothing, and it releases only the slot of a job
  // that the disable ended
  no_decline :
  assert property (@(posedge clk) disable iff (!rst_n || !active_q) !loop_enable && !$past(
      loop_enable
  ) |-> adapt_capture_decline == '0)
  else $error("lbg_adapt: decline raised with the loop disabled");

  // Capture read port
  rd_req_held :
  assert property (@(posedge clk) disable iff (!rst_n || !active_q)
      adapt_capture_rd_req.valid && !capture_adapt_rd_ready |=>
      adapt_capture_rd_req.valid && $stable(
      adapt_capture_rd_req
  ))
  else $error("lbg_adapt: read request changed before it was taken");

  rd_req_slot_busy :
  assert property (@(posedge clk) disable iff (!rst_n || !active_q)
      adapt_capture_rd_req.valid |-> adapt_capture_busy[adapt_capture_rd_req.slot])
  else $error("lbg_adapt: read of a slot that is not being measured");

  logic [CapReadLatency-1:0] rd_taken_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rd_taken_q <= '0;
    end else begin
      rd_taken_q <= {
        rd_taken_q[CapReadLatency-2:0], adapt_capture_rd_req.valid && capture_adapt_rd_ready
      };
    end
  end

  rd_rsp_latency :
  assert property (@(posedge clk) disable iff (!rst_n || !active_q)
      capture_adapt_rd_rsp.valid == rd_taken_q[CapReadLatency-1])
  else $error("lbg_adapt: read answer not %0d clocks after its request", CapReadLatency);

  // Reader requests
  reader_req_held :
  assert property (@(posedge clk) disable iff (!rst_n || !active_q)
      adapt_reader_req.valid && !reader_adapt_req_ready |=>
      adapt_reader_req.valid && $stable(
      adapt_reader_req
  ))
  else $error("lbg_adapt: pass request changed before the reader took it");

  reader_req_count :
  assert property (@(posedge clk) disable iff (!rst_n || !active_q)
      adapt_reader_req.valid |-> adapt_reader_req.count != '0)
  else $error("lbg_adapt: pass request of no samples");

  align_req_held :
  assert property (@(posedge clk) disable iff (!rst_n || !active_q)
      align_reader_req.valid && !reader_align_req_ready |=>
      align_reader_req.valid && $stable(
      align_reader_req
  ))
  else $error("lbg_align: pass request changed before it was taken");

  // Reader beats, framed by the count of their pass
  reader_beat_held :
  assert property (@(posedge clk) disable iff (!rst_n || !active_q)
      reader_adapt_beat.valid && !adapt_reader_beat_ready |=>
      reader_adapt_beat.valid && $stable(
      reader_adapt_beat
  ))
  else $error("lbg_adapt: reader beat changed before it was taken");

  int unsigned pass_counts[$];
  int unsigned pass_beat;
  logic beat_taken;
  logic req_taken;

  assign req_taken  = adapt_reader_req.valid && reader_adapt_req_ready;
  assign beat_taken = reader_adapt_beat.valid && adapt_reader_beat_ready;

  // The count of every taken pass waits until the last beat of the passes before it
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pass_counts.delete();
      pass_beat <= 0;
    end else begin
      if (beat_taken) begin
        if (pass_counts.size() == 0) begin
          $error("lbg_adapt: reader beat without a pass");
        end else begin
          if (reader_adapt_beat.first != (pass_beat == 0)) begin
            $error("lbg_adapt: first flag %0d on reader beat %0d", reader_adapt_beat.first,
                   pass_beat);
          end
          if (reader_adapt_beat.last != (pass_beat == pass_counts[0] - 1)) begin
            $error("lbg_adapt: last flag %0d on reader beat %0d of %0d", reader_adapt_beat.last,
                   pass_beat, pass_counts[0]);
          end
          if (pass_beat == pass_counts[0] - 1) begin
            void'(pass_counts.pop_front());
            pass_beat <= 0;
          end else begin
            pass_beat <= pass_beat + 1;
          end
        end
      end
      if (req_taken) begin
        pass_counts.push_back(int'(adapt_reader_req.count));
      end
    end
  end

  // History beats, exactly seven per capture, between the alignment's done and its apply pass
  logic [HistCountWidth-1:0] hist_beats_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hist_beats_q <= '0;
    end else if (adapt_capture_head_ready) begin
      hist_beats_q <= '0;
    end else if (hist_owner && beat_taken) begin
      hist_beats_q <= hist_beats_q + 1'b1;
    end
  end

  hist_beats_counted :
  assert property (@(posedge clk) disable iff (!rst_n || !active_q)
      hist_owner && beat_taken && reader_adapt_beat.last |->
      hist_beats_q == HistCountWidth'(HistSamples - 1))
  else $error("lbg_adapt: history pass of %0d beats", hist_beats_q + 1);

  // Alignment. After an edge done the alignment waits for the next start with no apply pass,
  // and after any other done the apply follows the history pass.
  logic edge_wait_q;
  logic apply_due_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      edge_wait_q <= 1'b0;
      apply_due_q <= 1'b0;
    end else if (align_start || align_apply) begin
      edge_wait_q <= 1'b0;
      apply_due_q <= 1'b0;
    end else if (align_adapt_done) begin
      edge_wait_q <= align_adapt_edge;
      apply_due_q <= !align_adapt_edge;
    end
  end

  start_idle :
  assert property (@(posedge clk) disable iff (!rst_n || !active_q)
      align_start |-> (!align_adapt_busy || edge_wait_q) && measuring)
  else $error("lbg_adapt: alignment started while busy");

  apply_after_done :
  assert property (@(posedge clk) disable iff (!rst_n || !active_q) align_apply |-> apply_due_q)
  else $error("lbg_adapt: apply without a done, or after an edge done");

  hist_after_done :
  assert property (@(posedge clk) disable iff (!rst_n || !active_q)
      hist_owner && !$past(hist_owner) |-> apply_due_q)
  else $error("lbg_adapt: history pass without a done, or after an edge done");

  edge_ends_measurement :
  assert property (@(posedge clk) disable iff (!rst_n || !active_q)
      align_adapt_done && align_adapt_edge |=> !measuring)
  else $error("lbg_adapt: measurement goes on after an edge done");

  done_while_aligning :
  assert property (@(posedge clk) disable iff (!rst_n || !active_q) align_adapt_done |-> aligning)
  else $error("lbg_align: done outside the search and gain phases");

  model_beat_held :
  assert property (@(posedge clk) disable iff (!rst_n || !active_q)
      align_model_beat.valid && !model_align_beat_ready |=>
      align_model_beat.valid && $stable(
      align_model_beat
  ))
  else $error("lbg_align: apply beat changed before it was taken");

  // Apply pass end. Beyond N the pass takes its 51 extra beats, the reader's 23 clocks from a
  // taken request to beat 0 and 14 clocks of the alignment's request and output pipeline. Only
  // a firmware buffer read or an error stage that holds a beat can delay the last beat.
  localparam int unsigned ApplyEndClocks = 2 * ApplyMargin + 15 + 23 + 14;

  logic                             apply_open_q;
  logic                             apply_stalled_q;
  logic        [ProcCountWidth-1:0] apply_count_q;
  int unsigned                      apply_clocks_q;
  int unsigned                      apply_end;
  logic                             apply_last_taken;

  assign apply_last_taken = align_model_beat.valid && model_align_beat_ready &&
      align_model_beat.last;
  assign apply_end = int'(apply_count_q) + ApplyEndClocks;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      apply_open_q <= 1'b0;
      apply_stalled_q <= 1'b0;
      apply_count_q <= '0;
      apply_clocks_q <= 0;
    end else begin
      if (align_start) begin
        apply_count_q <= align_count;
      end
      if (align_apply) begin
        apply_open_q <= 1'b1;
        apply_stalled_q <= !capture_adapt_rd_ready;
        apply_clocks_q <= 1;
      end else if (apply_open_q) begin
        apply_stalled_q <= apply_stalled_q || !capture_adapt_rd_ready ||
            (align_model_beat.valid && !model_align_beat_ready);
        apply_clocks_q <= apply_clocks_q + 1;
        if (apply_last_taken) begin
          apply_open_q <= 1'b0;
        end
      end
    end
  end

  apply_end_exact :
  assert property (@(posedge clk) disable iff (!rst_n || !active_q)
      apply_open_q && apply_last_taken && !apply_stalled_q |-> apply_clocks_q == apply_end)
  else
    $error(
        "lbg_adapt: last apply beat %0d clocks after the pulse, not N + %0d = %0d",
        apply_clocks_q,
        ApplyEndClocks,
        apply_end
    );

  apply_end_bound :
  assert property (@(posedge clk) disable iff (!rst_n || !active_q)
      apply_open_q && apply_last_taken |-> apply_clocks_q >= apply_end)
  else
    $error(
        "lbg_adapt: last apply beat %0d clocks after the pulse, before N + %0d = %0d",
        apply_clocks_q,
        ApplyEndClocks,
        apply_end
    );

  // Quality monitor, which is never stalled
  quality_done_applying :
  assert property (@(posedge clk) disable iff (!rst_n || !active_q) quality_adapt_done |-> applying)
  else $error("lbg_quality: done outside the apply phase");

  quality_done_after_align :
  assert property (@(posedge clk) disable iff (!rst_n || !active_q)
      quality_adapt_done |-> !align_adapt_busy)
  else $error("lbg_quality: done while the apply pass runs");

  quality_beats_applying :
  assert property (@(posedge clk) disable iff (!rst_n || !active_q)
      model_quality_beat.valid |-> applying)
  else $error("lbg_adapt: main-lobe beat outside the apply phase");

  // Accumulator stream: seven history beats, then processed samples up to the last one
  logic [HistCountWidth-1:0] xe_hist_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      xe_hist_q <= '0;
    end else if (model_accum_beat.valid && accum_ready && model_accum_beat.hist) begin
      xe_hist_q <= xe_hist_q + 1'b1;
    end else if (model_accum_beat.valid && accum_ready && model_accum_beat.last) begin
      xe_hist_q <= '0;
    end
  end

  xe_hist_first :
  assert property (@(posedge clk) disable iff (!rst_n || !active_q)
      model_accum_beat.valid |->
      model_accum_beat.hist == (xe_hist_q != HistCountWidth'(HistSamples)))
  else $error("lbg_obs_model: accumulator beat out of its history order");

  xe_held :
  assert property (@(posedge clk) disable iff (!rst_n || !active_q)
      model_accum_beat.valid && !accum_ready |=> model_accum_beat.valid && $stable(
      model_accum_beat
  ))
  else $error("lbg_obs_model: accumulator beat changed before it was taken");

  // The accumulator queue of a capture is empty when the next one is taken
  xe_empty_at_take :
  assert property (@(posedge clk) disable iff (!rst_n || !active_q)
      adapt_capture_head_ready |-> !model_accum_beat.valid)
  else $error("lbg_adapt: accumulator beats of the previous capture left at a take");

  xe_hist_no_last :
  assert property (@(posedge clk) disable iff (!rst_n || !active_q)
      model_accum_beat.valid && model_accum_beat.hist |-> !model_accum_beat.last)
  else $error("lbg_obs_model: history beat marked last");

  // Register window
  logic window_open_q;
  logic [WinCountWidth-1:0] window_clocks_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      window_open_q   <= 1'b0;
      window_clocks_q <= '0;
    end else if (regs_adapt_win_req.valid) begin
      window_open_q   <= 1'b1;
      window_clocks_q <= '0;
    end else if (adapt_regs_win_rsp.valid) begin
      window_open_q <= 1'b0;
    end else if (window_open_q && window_clocks_q != WinCountWidth'(WinMaxClocks)) begin
      window_clocks_q <= window_clocks_q + 1'b1;
    end
  end

  window_one_outstanding :
  assert property (@(posedge clk) disable iff (!rst_n || !active_q)
      regs_adapt_win_req.valid |-> !window_open_q)
  else $error("lbg_adapt: second window request before the answer");

  window_answer_expected :
  assert property (@(posedge clk) disable iff (!rst_n || !active_q)
      adapt_regs_win_rsp.valid |-> window_open_q)
  else $error("lbg_adapt: window answer without a request");

  window_answer_bounded :
  assert property (@(posedge clk) disable iff (!rst_n || !active_q)
      window_clocks_q != WinCountWidth'(WinMaxClocks))
  else $error("lbg_adapt: window answer later than %0d clocks", WinMaxClocks);

endmodule
