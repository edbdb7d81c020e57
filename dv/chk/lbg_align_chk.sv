// Alignment unit: engine handshakes, reader request and beats, apply stream and its credits
module lbg_align_chk
  import lbg_pkg::*;
  import lbg_capture_pkg::*;
  import lbg_adapt_pkg::*;
#(
    parameter int unsigned StateWidth  = 4,
    parameter int unsigned CreditWidth = 5,
    parameter int unsigned FifoDepth   = 16
) (
    input logic clk,
    input logic rst_n,

    input logic                                   adapt_align_start,
    input logic              [ProcCountWidth-1:0] adapt_align_count,
    input logic                                   adapt_align_apply,
    input logic                                   adapt_align_abort,
    input logic                                   align_adapt_done,
    input lbg_align_result_t                      align_adapt_result,
    input logic                                   align_adapt_no_peak,
    input logic                                   align_adapt_no_gain,
    input logic                                   align_adapt_edge,
    input logic                                   align_adapt_busy,

    input lbg_pass_req_t  align_reader_req,
    input logic           reader_align_req_ready,
    input lbg_pass_beat_t reader_align_beat,
    input logic           align_reader_beat_ready,
    input lbg_pass_beat_t align_model_beat,
    input logic           model_align_beat_ready,

    input logic [    StateWidth-1:0] state_q,
    input logic [ProcCountWidth-1:0] beats_q,
    input logic [ProcCountWidth-1:0] beat_index_q,
    input logic [   CreditWidth-1:0] credit_q,
    input logic                      fifo_push,
    input logic                      fifo_full,
    input logic                      farrow_low_valid,
    input logic                      farrow_high_valid,
    input logic                      side_valid,
    input logic                      select_done,
    input logic                      gain_done
);

  localparam logic [StateWidth-1:0] StateIdle = StateWidth'(0);
  localparam logic [StateWidth-1:0] StateSelect = StateWidth'(5);
  localparam logic [StateWidth-1:0] StateFit = StateWidth'(6);
  localparam logic [StateWidth-1:0] StateWait = StateWidth'(7);
  localparam int unsigned LastSample = CaptureSamples - 1;

  logic active_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      active_q <= 1'b0;
    end else begin
      active_q <= 1'b1;
    end
  end

  // Engine side
  controls_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
      {adapt_align_start, adapt_align_apply, adapt_align_abort}
  ))
  else $error("lbg_align: unknown start, apply or abort");

  status_known :
  assert property (@(posedge clk) disable iff (!rst_n || !active_q) !$isunknown(
      {
        align_adapt_done,
        align_adapt_busy,
        align_reader_req.valid,
        align_reader_beat_ready,
        align_model_beat.valid
      }
  ))
  else $error("lbg_align: unknown status or handshake output");

  count_in_range :
  assert property (@(posedge clk) disable iff (!rst_n)
      adapt_align_start |-> (adapt_align_count >= ProcCountWidth'(ProcMinSamples)) &&
                            (adapt_align_count <= ProcCountWidth'(ProcMaxSamples)))
  else $error("lbg_align: count %0d outside the processed range", adapt_align_count);

  start_taken :
  assert property (@(posedge clk) disable iff (!rst_n)
      adapt_align_start && !adapt_align_abort &&
      ((state_q == StateIdle) || (state_q == StateWait)) |=> align_adapt_busy && !align_adapt_done)
  else $error("lbg_align: start not taken");

  done_single :
  assert property (@(posedge clk) disable iff (!rst_n) align_adapt_done |=> !align_adapt_done)
  else $error("lbg_align: done longer than one clock");

  done_enters_wait :
  assert property (@(posedge clk) disable iff (!rst_n)
      align_adapt_done |-> (state_q == StateWait) && align_adapt_busy)
  else $error("lbg_align: done outside the wait for apply");

  result_known :
  assert property (@(posedge clk) disable iff (!rst_n) align_adapt_done |-> !$isunknown(
      {align_adapt_result, align_adapt_no_peak, align_adapt_no_gain, align_adapt_edge}
  ))
  else $error("lbg_align: unknown result at done");

  result_held :
  assert property (@(posedge clk) disable iff (!rst_n || !active_q) !$stable(
      {align_adapt_result, align_adapt_no_gain}
  ) |-> align_adapt_done)
  else $error("lbg_align: result changed without a done");

  // The search flags are set before the refinement and held until the next search
  flags_held_in_wait :
  assert property (@(posedge clk) disable iff (!rst_n)
      (state_q == StateWait) && !align_adapt_done && !adapt_align_abort |-> $stable(
      {align_adapt_no_peak, align_adapt_edge}
  ))
  else $error("lbg_align: a search flag changed while the result was valid");

  // A search whose correlations are all zero ends on lag 0, which is an edge lag
  no_peak_on_edge :
  assert property (@(posedge clk) disable iff (!rst_n)
      align_adapt_done && align_adapt_no_peak |-> align_adapt_edge &&
      (align_adapt_result.lag == '0) && (align_adapt_result.frac == '0))
  else $error("lbg_align: no peak without lag 0 and the edge flag");

  gain_normalized :
  assert property (@(posedge clk) disable iff (!rst_n)
      align_adapt_done && !align_adapt_no_gain |->
      ((align_adapt_result.gain.re >= 18'sd65536) || (align_adapt_result.gain.re <= -18'sd65536) ||
       (align_adapt_result.gain.im >= 18'sd65536) || (align_adapt_result.gain.im <= -18'sd65536)) &&
      (align_adapt_result.gain.re != -18'sd131072) && (align_adapt_result.gain.im != -18'sd131072))
  else $error("lbg_align: gain mantissa not normalized");

  idle_quiet :
  assert property (@(posedge clk) disable iff (!rst_n)
      !align_adapt_busy |-> !align_reader_req.valid && !align_reader_beat_ready &&
                            !align_model_beat.valid)
  else $error("lbg_align: handshake active while idle");

  select_in_state :
  assert property (@(posedge clk) disable iff (!rst_n) select_done |-> state_q == StateSelect)
  else $error("lbg_align: selection finished outside its state");

  gain_in_state :
  assert property (@(posedge clk) disable iff (!rst_n) gain_done |-> state_q == StateFit)
  else $error("lbg_align: gain fit finished outside its state");

  // Reader request
  request_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      align_reader_req.valid && !reader_align_req_ready && !adapt_align_abort |=>
      align_reader_req.valid && $stable(
      align_reader_req
  ))
  else $error("lbg_align: request dropped or changed before ready");

  // With the equalizer's neighbours, so the reader never supplies a zero from outside
  request_in_buffer :
  assert property (@(posedge clk) disable iff (!rst_n)
      align_reader_req.valid |->
      (int'(align_reader_req.ref_first) + int'(align_reader_req.count) - 1 <= LastSample) &&
      (int'(align_reader_req.obs_first) >= EqCentre) &&
      (int'(align_reader_req.obs_first) + int'(align_reader_req.count) - 1 + EqCentre <=
       LastSample) && (align_reader_req.count != '0))
  else $error("lbg_align: request reaches outside the buffers");

  request_ready_known :
  assert property (@(posedge clk) disable iff (!rst_n) align_reader_req.valid |-> !$isunknown(
      reader_align_req_ready
  ))
  else $error("lbg_align: unknown request ready");

  // Reader beats, counted by the unit
  beat_fields_known :
  assert property (@(posedge clk) disable iff (!rst_n)
      reader_align_beat.valid && align_reader_beat_ready |-> !$isunknown(
      reader_align_beat
  ))
  else $error("lbg_align: unknown beat taken");

  beat_marks :
  assert property (@(posedge clk) disable iff (!rst_n)
      reader_align_beat.valid && align_reader_beat_ready |->
      (reader_align_beat.first == (beat_index_q == '0)) &&
      (reader_align_beat.last == (beat_index_q == beats_q - 1'b1)))
  else $error("lbg_align: beat %0d of %0d with wrong first or last", beat_index_q, beats_q);

  beat_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      reader_align_beat.valid && !align_reader_beat_ready && !adapt_align_abort |=>
      reader_align_beat.valid && $stable(
      reader_align_beat
  ))
  else $error("lbg_align: reader beat dropped or changed before ready");

  beats_within_pass :
  assert property (@(posedge clk) disable iff (!rst_n)
      align_reader_beat_ready |-> beat_index_q < beats_q)
  else $error("lbg_align: ready beyond the pass count");

  // Filters and their side pipeline stay in step
  filters_aligned :
  assert property (@(posedge clk) disable iff (!rst_n)
      (farrow_low_valid == side_valid) && (farrow_high_valid == side_valid))
  else $error("lbg_align: Farrow output out of step with its reference");

  // Apply stream
  model_valid_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      align_model_beat.valid && !model_align_beat_ready && !adapt_align_abort |=>
      align_model_beat.valid && $stable(
      align_model_beat
  ))
  else $error("lbg_align: apply beat dropped or changed before ready");

  model_ready_known :
  assert property (@(posedge clk) disable iff (!rst_n) align_model_beat.valid |-> !$isunknown(
      model_align_beat_ready
  ))
  else $error("lbg_align: unknown model ready");

  fifo_room :
  assert property (@(posedge clk) disable iff (!rst_n) fifo_push |-> !fifo_full)
  else $error("lbg_align: apply FIFO pushed while full");

  credits_in_range :
  assert property (@(posedge clk) disable iff (!rst_n) credit_q <= CreditWidth'(FifoDepth))
  else $error("lbg_align: credit count %0d above the FIFO depth", credit_q);

  // Apply beats between the pulse and the last beat
  logic [ProcCountWidth-1:0] apply_count_q;
  logic [ProcCountWidth-1:0] apply_sent_q;
  logic                      applying_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      apply_count_q <= '0;
      apply_sent_q <= '0;
      applying_q <= 1'b0;
    end else if (adapt_align_abort) begin
      applying_q <= 1'b0;
    end else begin
      if (adapt_align_start && ((state_q == StateIdle) || (state_q == StateWait))) begin
        apply_count_q <= adapt_align_count + ProcCountWidth'(2 * ApplyMargin);
        applying_q <= 1'b0;
      end else if (adapt_align_apply && (state_q == StateWait)) begin
        applying_q   <= 1'b1;
        apply_sent_q <= '0;
      end
      if (align_model_beat.valid && model_align_beat_ready) begin
        apply_sent_q <= apply_sent_q + 1'b1;
        if (align_model_beat.last) begin
          applying_q <= 1'b0;
        end
      end
    end
  end

  apply_only_when_asked :
  assert property (@(posedge clk) disable iff (!rst_n) align_model_beat.valid |-> applying_q)
  else $error("lbg_align: apply beat without an apply pulse");

  apply_marks :
  assert property (@(posedge clk) disable iff (!rst_n)
      align_model_beat.valid && model_align_beat_ready |->
      (align_model_beat.first == (apply_sent_q == '0)) &&
      (align_model_beat.last == (apply_sent_q == apply_count_q - 1'b1)))
  else $error("lbg_align: apply beat %0d with wrong first or last", apply_sent_q);

  busy_until_last :
  assert property (@(posedge clk) disable iff (!rst_n)
      applying_q && !adapt_align_abort |-> align_adapt_busy)
  else $error("lbg_align: busy dropped before the last apply beat");

  apply_start_cover :
  cover property (@(posedge clk) disable iff (!rst_n) adapt_align_apply && (state_q == StateWait));

endmodule
